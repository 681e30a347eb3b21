rtl/lmc_pkg.sv
rtl/lmc_map_resolve.sv
rtl/lmc_map_spare_table.sv
rtl/lmc_map_copy_window.sv
rtl/lmc_addr_map.sv
rtl/lmc_addr_map_checker.sv
dv/unit/addr_map/tb_addr_map.sv

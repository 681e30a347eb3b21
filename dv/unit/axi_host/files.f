rtl/lmc_pkg.sv
rtl/lmc_ram_1r1w.sv
rtl/lmc_host_split.sv
rtl/lmc_host_read_split.sv
rtl/lmc_host_read_tags.sv
rtl/lmc_host_read_data.sv
rtl/lmc_host_write.sv
rtl/lmc_axi_host.sv
rtl/lmc_axi_host_checker.sv
dv/unit/axi_host/tb_axi_host.sv

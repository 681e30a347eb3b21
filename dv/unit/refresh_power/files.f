rtl/lmc_pkg.sv
rtl/lmc_refresh_power.sv
rtl/lmc_refresh_power_checker.sv
dv/unit/refresh_power/tb_refresh_power.sv

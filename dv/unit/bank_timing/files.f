rtl/lmc_pkg.sv
rtl/lmc_bank_pkg.sv
rtl/lmc_bank_timer.sv
rtl/lmc_bank_layer.sv
rtl/lmc_bank_timing.sv
rtl/lmc_bank_timing_checker.sv
dv/unit/bank_timing/tb_bank_timing.sv

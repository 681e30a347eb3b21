rtl/lmc_pkg.sv
rtl/lmc_seq_copy.sv
rtl/lmc_reconfig_seq.sv
rtl/lmc_reconfig_seq_checker.sv
dv/unit/reconfig_seq/tb_reconfig_seq.sv

rtl/lmc_pkg.sv
rtl/lmc_sync.sv
rtl/lmc_regs_pkg.sv
rtl/lmc_regs_config.sv
rtl/lmc_regs_counters.sv
rtl/lmc_regs_err_log.sv
rtl/lmc_regs.sv
rtl/lmc_apb_cdc.sv
rtl/lmc_regs_checker.sv
rtl/lmc_apb_cdc_checker.sv
dv/unit/regs/tb_regs_model_pkg.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs/header_check.c

+incdir+dv/tb
-f rtl/lmc.f
-f rtl/lmc_checkers.f
dv/tb/lmc_axi_if.sv
dv/tb/lmc_apb_if.sv
dv/tb/lmc_stack_model.sv
dv/tb/lmc_tb_pkg.sv
dv/tb/lmc_regs_header.cpp
dv/tests/lmc_test_base.sv
dv/tests/lmc_config_tests.sv
dv/tests/lmc_maintenance_tests.sv
dv/tests/lmc_reconfig_tests.sv
dv/tests/lmc_dual_tests.sv
dv/tb/lmc_dual_side.sv
dv/tb/tb_dual.sv

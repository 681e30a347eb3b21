+incdir+dv/tb
-f rtl/lmc.f
-f rtl/lmc_checkers.f
dv/tb/lmc_axi_if.sv
dv/tb/lmc_apb_if.sv
dv/tb/lmc_stack_model.sv
dv/tb/lmc_tb_pkg.sv
dv/tb/lmc_regs_header.cpp
dv/tests/lmc_test_base.sv
dv/tests/lmc_ordering_tests.sv
dv/tests/lmc_system_tests.sv
dv/tests/lmc_config_tests.sv
dv/tests/lmc_maintenance_tests.sv
dv/tests/lmc_timing_tests.sv
dv/tests/lmc_conformance_tests.sv
dv/tests/lmc_reconfig_tests.sv
dv/tests/lmc_power_switch_tests.sv
dv/tests/lmc_power_window_tests.sv
dv/tests/lmc_target_tests.sv
dv/tests/lmc_policy_tests.sv
dv/tests/lmc_bank_policy_tests.sv
dv/tests/lmc_admission_tests.sv
dv/tests/lmc_dram_rule_tests.sv
dv/tests/lmc_wait_bound_tests.sv
dv/tests/lmc_tests.sv
dv/tb/tb_top.sv

rtl/lmc_addr_map_checker.sv
rtl/lmc_apb_cdc_checker.sv
rtl/lmc_axi_host_checker.sv
rtl/lmc_bank_timing_checker.sv
rtl/lmc_cmd_queue_checker.sv
rtl/lmc_phy_if_checker.sv
rtl/lmc_reconfig_seq_checker.sv
rtl/lmc_refresh_power_checker.sv
rtl/lmc_regs_checker.sv
rtl/lmc_scheduler_checker.sv
rtl/lmc_scrub_checker.sv
rtl/lmc_slot_engine_checker.sv
rtl/lmc_slot_ring_checker.sv

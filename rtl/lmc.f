rtl/lmc_pkg.sv
rtl/lmc_bank_pkg.sv
rtl/lmc_regs_pkg.sv
rtl/lmc_sync.sv
rtl/lmc_ram_1r1w.sv
rtl/lmc_ecc_enc.sv
rtl/lmc_ecc_dec.sv
rtl/lmc_apb_cdc.sv
rtl/lmc_regs_config.sv
rtl/lmc_regs_counters.sv
rtl/lmc_regs_err_log.sv
rtl/lmc_regs.sv
rtl/lmc_host_split.sv
rtl/lmc_host_read_split.sv
rtl/lmc_host_read_tags.sv
rtl/lmc_host_read_data.sv
rtl/lmc_host_write.sv
rtl/lmc_axi_host.sv
rtl/lmc_map_resolve.sv
rtl/lmc_map_spare_table.sv
rtl/lmc_map_copy_window.sv
rtl/lmc_addr_map.sv
rtl/lmc_queue_rr_arbiter.sv
rtl/lmc_queue_age_matrix.sv
rtl/lmc_queue_bank_matrix.sv
rtl/lmc_queue_row_track.sv
rtl/lmc_queue_rd_entries.sv
rtl/lmc_queue_wr_entries.sv
rtl/lmc_queue_data_buffer.sv
rtl/lmc_queue_forward.sv
rtl/lmc_queue_fill.sv
rtl/lmc_cmd_queue.sv
rtl/lmc_sched_pkg.sv
rtl/lmc_sched_cand.sv
rtl/lmc_sched_pick.sv
rtl/lmc_sched_mode.sv
rtl/lmc_sched_page.sv
rtl/lmc_sched_refresh.sv
rtl/lmc_sched_policy.sv
rtl/lmc_sched_mask.sv
rtl/lmc_sched_rows.sv
rtl/lmc_sched_status.sv
rtl/lmc_scheduler.sv
rtl/lmc_bank_timer.sv
rtl/lmc_bank_layer.sv
rtl/lmc_bank_timing.sv
rtl/lmc_slot_due.sv
rtl/lmc_slot_ring.sv
rtl/lmc_slot_write.sv
rtl/lmc_slot_read_control.sv
rtl/lmc_slot_read_slice.sv
rtl/lmc_slot_read.sv
rtl/lmc_slot_engine.sv
rtl/lmc_refresh_power.sv
rtl/lmc_scrub.sv
rtl/lmc_seq_copy.sv
rtl/lmc_reconfig_seq.sv
rtl/lmc_phy_if.sv
rtl/lmc_top.sv

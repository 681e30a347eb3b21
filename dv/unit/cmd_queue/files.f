rtl/lmc_pkg.sv
rtl/lmc_ram_1r1w.sv
rtl/lmc_queue_age_matrix.sv
rtl/lmc_queue_bank_matrix.sv
rtl/lmc_queue_rr_arbiter.sv
rtl/lmc_queue_row_track.sv
rtl/lmc_queue_rd_entries.sv
rtl/lmc_queue_wr_entries.sv
rtl/lmc_queue_data_buffer.sv
rtl/lmc_queue_fill.sv
rtl/lmc_queue_forward.sv
rtl/lmc_cmd_queue.sv
rtl/lmc_cmd_queue_checker.sv
dv/unit/cmd_queue/tb_cmd_queue_pkg.sv
dv/unit/cmd_queue/tb_cmd_queue.sv

# Two read and two write entries, 16 lines
# Unbounded proof by k-induction over 8 cycles

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top lmc_queue_formal lmc_pkg.sv lmc_ram_1r1w.sv lmc_queue_rr_arbiter.sv lmc_queue_age_matrix.sv lmc_queue_bank_matrix.sv lmc_queue_row_track.sv lmc_queue_rd_entries.sv lmc_queue_wr_entries.sv lmc_queue_fill.sv lmc_queue_forward.sv lmc_queue_data_buffer.sv lmc_cmd_queue.sv lmc_queue_formal.sv
prep -top lmc_queue_formal
flatten
memory_map
opt -full
async2sync
simplemap t:$ff t:$dff t:$dffe t:$sdff t:$sdffe t:$adff t:$adffe
opt_clean

[files]
rtl/lmc_pkg.sv
rtl/lmc_ram_1r1w.sv
rtl/lmc_queue_rr_arbiter.sv
rtl/lmc_queue_age_matrix.sv
rtl/lmc_queue_bank_matrix.sv
rtl/lmc_queue_row_track.sv
rtl/lmc_queue_rd_entries.sv
rtl/lmc_queue_wr_entries.sv
rtl/lmc_queue_fill.sv
rtl/lmc_queue_forward.sv
rtl/lmc_queue_data_buffer.sv
rtl/lmc_cmd_queue.sv
formal/lmc_queue_formal.sv

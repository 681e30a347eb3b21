# Independent organization, full rate, timing set 0 defaults, two layers
# Engine lanes match the reference placement
# Bounded proof from reset, 72 cycles deep

[options]
mode bmc
depth 72

[engines]
abc bmc3

[script]
read_slang --top lmc_slot_formal -G MERGED=0 -G HALF_RATE=0 -G READ_LATENCY=12 -G WRITE_LATENCY=6 lmc_pkg.sv lmc_ecc_enc.sv lmc_ecc_dec.sv lmc_ram_1r1w.sv lmc_slot_due.sv lmc_slot_ring.sv lmc_slot_write.sv lmc_slot_read_control.sv lmc_slot_read_slice.sv lmc_slot_read.sv lmc_slot_engine.sv lmc_slot_formal.sv
prep -top lmc_slot_formal
flatten
memory_map
opt -full
async2sync
simplemap t:$ff t:$dff t:$dffe t:$sdff t:$sdffe t:$adff t:$adffe
opt_clean

[files]
rtl/lmc_pkg.sv
rtl/lmc_ecc_enc.sv
rtl/lmc_ecc_dec.sv
rtl/lmc_ram_1r1w.sv
rtl/lmc_slot_due.sv
rtl/lmc_slot_ring.sv
rtl/lmc_slot_write.sv
rtl/lmc_slot_read_control.sv
rtl/lmc_slot_read_slice.sv
rtl/lmc_slot_read.sv
rtl/lmc_slot_engine.sv
formal/lmc_slot_formal.sv

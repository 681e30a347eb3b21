# Reachability of the slot harness covers, independent organization, half rate

[options]
mode cover
depth 32

[engines]
smtbmc yices

[script]
read_slang --top lmc_slot_formal -G MERGED=0 -G HALF_RATE=1 -G READ_LATENCY=14 -G WRITE_LATENCY=7 lmc_pkg.sv lmc_ecc_enc.sv lmc_ecc_dec.sv lmc_ram_1r1w.sv lmc_slot_due.sv lmc_slot_ring.sv lmc_slot_write.sv lmc_slot_read_control.sv lmc_slot_read_slice.sv lmc_slot_read.sv lmc_slot_engine.sv lmc_slot_formal.sv
prep -top lmc_slot_formal
flatten
opt -full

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

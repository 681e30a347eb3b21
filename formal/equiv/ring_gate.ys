# Read lmc_slot_write of the gate side, flatten it and name the top gate
read_slang --top lmc_slot_write gate/rtl/lmc_pkg.sv gate/rtl/lmc_ram_1r1w.sv gate/rtl/lmc_ecc_enc.sv gate/rtl/lmc_slot_due.sv gate/rtl/lmc_slot_ring.sv gate/rtl/lmc_slot_write.sv
hierarchy -top lmc_slot_write
proc
flatten
memory -nomap
memory_map
opt_clean
rename lmc_slot_write gate
stat
write_rtlil gate.il

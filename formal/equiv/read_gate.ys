# Read lmc_slot_read of the gate side, flatten it and name the top gate
read_slang --top lmc_slot_read gate/rtl/lmc_pkg.sv gate/rtl/lmc_ecc_enc.sv gate/rtl/lmc_ecc_dec.sv gate/rtl/lmc_slot_due.sv gate/rtl/lmc_slot_read_control.sv gate/rtl/lmc_slot_read_slice.sv gate/rtl/lmc_slot_read.sv
hierarchy -top lmc_slot_read
proc
flatten
memory -nomap
memory_map
opt_clean
rename lmc_slot_read gate
stat
write_rtlil gate.il

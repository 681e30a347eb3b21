# Read lmc_slot_read of the gold side, flatten it and name the top gold
read_slang --top lmc_slot_read gold/rtl/lmc_pkg.sv gold/rtl/lmc_ecc_enc.sv gold/rtl/lmc_ecc_dec.sv gold/rtl/lmc_slot_due.sv gold/rtl/lmc_slot_read.sv
hierarchy -top lmc_slot_read
proc
flatten
memory -nomap
memory_map
opt_clean
rename lmc_slot_read gold
stat
write_rtlil gold.il

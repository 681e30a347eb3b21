# Read lmc_slot_write of the gold side, flatten it and name the top gold
read_slang --top lmc_slot_write gold/rtl/lmc_pkg.sv gold/rtl/lmc_ram_1r1w.sv gold/rtl/lmc_ecc_enc.sv gold/rtl/lmc_slot_due.sv gold/rtl/lmc_slot_write.sv
hierarchy -top lmc_slot_write
proc
flatten
memory -nomap
memory_map
opt_clean
rename lmc_slot_write gold
stat
write_rtlil gold.il

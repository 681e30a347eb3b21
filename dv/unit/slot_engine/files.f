rtl/lmc_pkg.sv
rtl/lmc_ram_1r1w.sv
rtl/lmc_ecc_enc.sv
rtl/lmc_ecc_dec.sv
rtl/lmc_slot_due.sv
rtl/lmc_slot_ring.sv
rtl/lmc_slot_write.sv
rtl/lmc_slot_read_control.sv
rtl/lmc_slot_read_slice.sv
rtl/lmc_slot_read.sv
rtl/lmc_slot_engine.sv
rtl/lmc_slot_engine_checker.sv
rtl/lmc_slot_ring_checker.sv
dv/unit/slot_engine/tb_slot_engine.sv

rtl/lmc_pkg.sv
rtl/lmc_ecc_enc.sv
rtl/lmc_ecc_dec.sv
dv/unit/ecc/tb_ecc.sv

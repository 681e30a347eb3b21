rtl/lmc_cover_top.sv

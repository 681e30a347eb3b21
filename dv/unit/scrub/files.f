rtl/lmc_pkg.sv
rtl/lmc_scrub.sv
rtl/lmc_scrub_checker.sv
dv/unit/scrub/tb_scrub.sv

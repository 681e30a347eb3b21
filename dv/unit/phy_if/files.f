rtl/lmc_pkg.sv
rtl/lmc_phy_if.sv
rtl/lmc_phy_if_checker.sv
dv/unit/phy_if/tb_phy_if.sv

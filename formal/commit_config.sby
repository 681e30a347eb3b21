# Shadow groups of the register block change together at the apply
# Unbounded proof by k-induction

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top lmc_commit_config_formal lmc_pkg.sv lmc_regs_pkg.sv lmc_regs_config.sv lmc_commit_config_formal.sv
prep -top lmc_commit_config_formal

[files]
rtl/lmc_pkg.sv
rtl/lmc_regs_pkg.sv
rtl/lmc_regs_config.sv
formal/lmc_commit_config_formal.sv

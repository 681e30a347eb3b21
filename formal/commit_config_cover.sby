# Reachability of the shadow commit covers

[options]
mode cover
depth 20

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

[options]
mode cover
depth 30

[engines]
smtbmc yices

[script]
read_slang --top lmc_commit_formal lmc_pkg.sv lmc_seq_copy.sv lmc_reconfig_seq.sv lmc_commit_formal.sv
prep -top lmc_commit_formal

[files]
rtl/lmc_pkg.sv
rtl/lmc_seq_copy.sv
rtl/lmc_reconfig_seq.sv
formal/lmc_commit_formal.sv

# Reachability of the bank progress covers

[options]
mode cover
depth 8

[engines]
smtbmc yices

[script]
read_slang --top lmc_sched_progress_formal lmc_pkg.sv lmc_bank_pkg.sv lmc_sched_pkg.sv lmc_sched_cand.sv lmc_sched_mode.sv lmc_sched_page.sv lmc_sched_pick.sv lmc_sched_refresh.sv lmc_sched_policy.sv lmc_sched_mask.sv lmc_sched_rows.sv lmc_sched_status.sv lmc_scheduler.sv lmc_sched_progress_formal.sv
prep -top lmc_sched_progress_formal
flatten
opt -full

[files]
rtl/lmc_pkg.sv
rtl/lmc_bank_pkg.sv
rtl/lmc_sched_pkg.sv
rtl/lmc_sched_cand.sv
rtl/lmc_sched_mode.sv
rtl/lmc_sched_page.sv
rtl/lmc_sched_pick.sv
rtl/lmc_sched_refresh.sv
rtl/lmc_sched_policy.sv
rtl/lmc_sched_mask.sv
rtl/lmc_sched_rows.sv
rtl/lmc_sched_status.sv
rtl/lmc_scheduler.sv
formal/lmc_sched_progress_formal.sv

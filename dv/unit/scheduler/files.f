rtl/lmc_pkg.sv
rtl/lmc_bank_pkg.sv
rtl/lmc_sched_pkg.sv
rtl/lmc_sched_pick.sv
rtl/lmc_sched_cand.sv
rtl/lmc_sched_mode.sv
rtl/lmc_sched_refresh.sv
rtl/lmc_sched_page.sv
rtl/lmc_sched_policy.sv
rtl/lmc_sched_mask.sv
rtl/lmc_sched_rows.sv
rtl/lmc_sched_status.sv
rtl/lmc_scheduler.sv
rtl/lmc_scheduler_checker.sv
dv/unit/scheduler/tb_sched_bank_pkg.sv
dv/unit/scheduler/tb_sched_queue_pkg.sv
dv/unit/scheduler/tb_sched_ref_pkg.sv
dv/unit/scheduler/tb_scheduler.sv

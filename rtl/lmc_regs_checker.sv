// Register block assertions

module lmc_regs_checker
  import lmc_pkg::*;
  import lmc_regs_pkg::*;
(
  input logic                 clk,
  input logic                 rst_n,
  input logic                 cdc_regs_req,
  input logic [11:0]          cdc_regs_addr,
  input logic                 regs_cdc_ack,
  input logic [31:0]          regs_cdc_rdata,
  input logic                 regs_cdc_error,
  input lmc_cfg_t             regs_all_cfg,
  input lmc_commit_req_t      regs_seq_commit,
  input logic                 seq_regs_commit_apply,
  input logic                 seq_regs_spare_done,
  input lmc_spare_wr_t        regs_seq_spare_start,
  input lmc_spare_wr_t        regs_map_spare_wr,
  input logic                 regs_init_start,
  input logic                 init_all_done,
  input logic                 irq,
  input logic                 exec,
  input logic                 access_start,
  input logic                 init_started,
  input logic                 spare_busy_q,
  input logic [7:0]           int_status_q,
  input logic [7:0]           int_enable_q,
  input logic [3:0]           log_count,
  input logic                 commit_go,
  input logic                 map_changed,
  input logic                 policy_changed,
  input logic                 select_changed,
  input lmc_map_cfg_t         shadow_map,
  input logic                 shadow_timing_sel,
  input lmc_sched_cfg_t       shadow_sched,
  input lmc_scrub_cfg_t       shadow_scrub
);

  lmc_timing_t active_timing;

  default clocking cb @(posedge clk);
  endclocking

  assign active_timing = regs_all_cfg.timing[regs_all_cfg.timing_sel];

  default disable iff (!rst_n);

  // Four-phase handshake on the core side
  a_ack_after_req: assert property ($rose(regs_cdc_ack) |-> cdc_regs_req);
  a_ack_until_drop: assert property (regs_cdc_ack && cdc_regs_req |=> regs_cdc_ack);
  a_ack_drop: assert property ($fell(regs_cdc_ack) |-> !cdc_regs_req);
  a_one_access: assert property (access_start |-> !regs_cdc_ack);
  a_exec_once: assert property (exec |=> !exec);
  a_response_held: assert property (regs_cdc_ack && $past(regs_cdc_ack)
                                    |-> $stable(regs_cdc_rdata) && $stable(regs_cdc_error));
  a_address_held: assert property (cdc_regs_req && $past(cdc_regs_req) |-> $stable(cdc_regs_addr));

  // No access is carried out while the core is in reset or before it saw the request
  // Flops reach their reset value at the first edge in reset, and a run can
  // start in reset with no reset edge, so the check starts one edge later
  bit clk_seen = 1'b0;

  always @(posedge clk) begin
    clk_seen <= 1'b1;
  end

  a_no_access_in_reset: assert property (@(posedge clk) disable iff (1'b0)
                                         clk_seen && !rst_n |-> !regs_cdc_ack);

  // Commit handshake
  a_commit_held: assert property (regs_seq_commit.valid && !seq_regs_commit_apply
                                  |=> regs_seq_commit.valid && $stable(regs_seq_commit));
  a_commit_clear: assert property (seq_regs_commit_apply && regs_seq_commit.valid |=> !regs_seq_commit.valid);
  a_apply_pending: assert property (seq_regs_commit_apply |-> regs_seq_commit.valid);
  a_commit_after_init: assert property (regs_seq_commit.valid |-> init_started);

  // The address map, policy and select change only at a commit or INIT.START
  a_map_commit: assert property (!$stable(regs_all_cfg.map) |-> $past(seq_regs_commit_apply) || $past(exec));
  a_sched_commit: assert property (!$stable(regs_all_cfg.sched) |-> $past(seq_regs_commit_apply) || $past(exec));
  a_select_commit: assert property (!$stable(regs_all_cfg.timing_sel)
                                    |-> $past(seq_regs_commit_apply) || $past(exec));
  a_timing_active: assert property (init_started && $past(init_started) && !$stable(regs_all_cfg.timing)
                                    |-> $past(exec) && $stable(active_timing));

  // Pulses
  a_init_once: assert property (regs_init_start |-> !$past(init_started));
  a_init_pulse: assert property (regs_init_start |=> !regs_init_start);
  a_spare_wr_pulse: assert property (regs_map_spare_wr.valid |=> !regs_map_spare_wr.valid);
  a_spare_start_pulse: assert property (regs_seq_spare_start.valid |=> !regs_seq_spare_start.valid);
  a_spare_start: assert property (regs_seq_spare_start.valid |-> init_all_done && spare_busy_q
                                                                 && regs_seq_spare_start.entry.valid);
  a_spare_done: assert property (seq_regs_spare_done |-> spare_busy_q);

  // Interrupt line and error log
  a_irq: assert property (irq == ((int_status_q & int_enable_q) != '0));
  a_log_count: assert property (log_count <= 4'(LMC_ERR_LOG_ENTRIES));

  a_known: assert property (!$isunknown({regs_cdc_ack, regs_seq_commit, regs_init_start, regs_map_spare_wr.valid,
                                         regs_seq_spare_start.valid, irq}));

  // Shadow commit, also proved by the formal commit harness
  logic apply;

  assign apply = seq_regs_commit_apply && regs_seq_commit.valid;

  a_apply_map_shadow: assert property (apply && map_changed |=> regs_all_cfg.map == $past(shadow_map));
  a_apply_map_kept: assert property (apply && !map_changed |=> $stable(regs_all_cfg.map));
  a_apply_policy_shadow: assert property (apply && policy_changed
                                          |=> regs_all_cfg.sched == $past(shadow_sched)
                                              && regs_all_cfg.scrub == $past(shadow_scrub));
  a_apply_policy_kept: assert property (apply && !policy_changed
                                        |=> $stable(regs_all_cfg.sched) && $stable(regs_all_cfg.scrub));
  a_apply_select_shadow: assert property (apply && select_changed
                                          |=> regs_all_cfg.timing_sel == $past(shadow_timing_sel));
  a_apply_select_kept: assert property (apply && !select_changed |=> $stable(regs_all_cfg.timing_sel));
  a_set_inactive: assert property ($past(init_started) && !$stable(regs_all_cfg.timing)
                                   |-> $past(commit_go)
                                       && $stable(regs_all_cfg.timing[$past(regs_all_cfg.timing_sel)]));
  a_set_locked: assert property ($past(regs_seq_commit.valid) |-> $stable(regs_all_cfg.timing));

  // Both timing sets keep latencies that the data paths serve
  for (genvar set = 0; set < 2; set++) begin : g_latency
    a_latency_served: assert property (32'(regs_all_cfg.timing[set].rl) >= RL_MIN
                                       && 32'(regs_all_cfg.timing[set].wl) >= WL_MIN);
  end

endmodule

bind lmc_regs lmc_regs_checker u_checker (
  .log_count         (u_err_log.count_q),
  .map_changed       (u_config.map_changed_q),
  .policy_changed    (u_config.policy_changed_q),
  .select_changed    (u_config.timing_sel_changed_q),
  .shadow_map        (u_config.shadow_map_q),
  .shadow_timing_sel (u_config.shadow_timing_sel_q),
  .shadow_sched      (u_config.shadow_policy_q.sched),
  .shadow_scrub      (u_config.shadow_policy_q.scrub),
  .*
);

// Refresh and power checker

module lmc_refresh_power_checker
  import lmc_pkg::*;
#(
  parameter int unsigned LAYERS_MAX = LMC_LAYERS_MAX
) (
  input logic                              clk,
  input logic                              rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // The checker reads only the fields its properties need
  input lmc_cfg_t                          cfg,
  input logic                              init_all_done,
  input logic                              init_pwr_training,
  input logic                              host_pwr_wake,
  input logic                              host_pwr_idle,
  input logic                              map_pwr_idle,
  input logic                              sched_pwr_idle,
  input logic                              bank_pwr_powerdown,
  input logic                              bank_pwr_selfrefresh,
  input logic                              seq_pwr_block,
  input lmc_ref_req_t [LMC_LAYERS_MAX-1:0] ref_sched_req,
  input lmc_row_cmd_t                      pwr_sched_cmd,
  // verilator lint_on UNUSEDSIGNAL
  input logic                              sched_pwr_ready,
  input logic                              pwr_sched_yield,
  input logic                              pwr_sched_quiesce,
  input logic                              pwr_all_active,
  input logic [LMC_LAYERS_MAX-1:0][4:0]    pwr_regs_debt,
  input logic [1:0]                        pwr_regs_state
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Remember the last cycle's view
  logic                               selfrefresh_q;
  logic                               block_q;
  logic [LMC_LAYERS_MAX-1:0][4:0]     debt_q;
  logic                               sre_q;
  logic                               all_bank_q;
  logic                               refresh_q;
  logic                               done_q;
  logic                               training_q;
  logic                               sre_now;
  logic                               sre_first;

  assign sre_now   = pwr_sched_cmd.valid && (pwr_sched_cmd.op == LMC_ROW_SRE);
  assign sre_first = sre_now && !sre_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      selfrefresh_q <= 1'b0;
      block_q       <= 1'b0;
      debt_q        <= '0;
      sre_q         <= 1'b0;
      all_bank_q    <= 1'b0;
      refresh_q     <= 1'b0;
      done_q        <= 1'b0;
      training_q    <= 1'b0;
    end else begin
      selfrefresh_q <= bank_pwr_selfrefresh;
      block_q       <= seq_pwr_block;
      debt_q        <= pwr_regs_debt;
      sre_q         <= sre_now;
      all_bank_q    <= cfg.power.all_bank;
      refresh_q     <= cfg.power.refresh_enable;
      done_q        <= init_all_done;
      training_q    <= init_pwr_training;
    end
  end

  // Debt stays within the postponement and pull-in limits
  for (genvar l = 0; l < LAYERS_MAX; l++) begin : g_layer
    logic signed [4:0] debt;
    logic              used;

    assign debt = signed'(pwr_regs_debt[l]);
    assign used = cfg.boot.merged ? (l == 0) : (l < (1 << cfg.boot.layers_log2));

    a_debt_bound : assert property ((debt <= 5'sd8) && (debt >= -5'sd8))
      else $error("layer %0d refresh debt %0d out of bounds", l, debt);

    a_forced_at_limit : assert property (ref_sched_req[l].forced |-> ref_sched_req[l].valid)
      else $error("layer %0d forced request without valid", l);

    // A debt of 5 or more keeps its refresh forced, with REFRESH.ENABLE clear too, except while the PHY trains
    a_forced_kept : assert property (
      used && done_q && !training_q && (debt >= 5'sd5) |-> ref_sched_req[l].forced
    ) else $error("layer %0d at debt %0d without a forced refresh", l, debt);

    // The snapshot may be served only by a refresh forced from below a debt of 5, and never at a debt of 7
    a_serve_forced : assert property (ref_sched_req[l].serve |-> ref_sched_req[l].forced)
      else $error("layer %0d serve flag without a forced refresh", l);

    a_serve_below_limit : assert property (ref_sched_req[l].serve |-> (debt <= 5'sd6))
      else $error("layer %0d serve flag at debt %0d", l, debt);

    a_serve_from_five : assert property (
      ref_sched_req[l].serve && !$past(ref_sched_req[l].forced) |-> (signed'(debt_q[l]) <= 5'sd4)
    ) else $error("layer %0d serve flag raised from debt %0d", l, signed'(debt_q[l]));

    // The bank after the pointer is held from a debt of 6
    a_hold_next : assert property (
      ref_sched_req[l].hold_next == (ref_sched_req[l].forced && (debt >= 5'sd6))
    ) else $error("layer %0d hold flag %0b at debt %0d", l, ref_sched_req[l].hold_next, debt);

    a_unused_layer_quiet : assert property (!used |-> !ref_sched_req[l].valid && (debt == '0))
      else $error("unused layer %0d requests refresh", l);

    // The unit presents its own SRE only once every layer is pulled in
    a_sre_pulled_in : assert property (
      used && refresh_q && sre_first |-> (debt <= (all_bank_q ? 5'sd0 : -5'sd4))
    ) else $error("layer %0d at debt %0d when SRE is presented", l, debt);

    // The stack refreshes itself, so the debt holds through self-refresh
    a_debt_held : assert property (
      (selfrefresh_q && bank_pwr_selfrefresh) |-> (pwr_regs_debt[l] == debt_q[l])
    ) else $error("layer %0d debt changed in self-refresh", l);
  end

  // Power command requests
  logic entry_request;

  assign entry_request = pwr_sched_cmd.valid
                         && ((pwr_sched_cmd.op == LMC_ROW_PDE) || (pwr_sched_cmd.op == LMC_ROW_SRE));

  a_cmd_kind : assert property (
    pwr_sched_cmd.valid
    |-> ((pwr_sched_cmd.op == LMC_ROW_PDE) || (pwr_sched_cmd.op == LMC_ROW_PDX)
         || (pwr_sched_cmd.op == LMC_ROW_SRE) || (pwr_sched_cmd.op == LMC_ROW_SRX))
        && pwr_sched_cmd.all_layers
  ) else $error("unexpected power command %0d", pwr_sched_cmd.op);

  // An idle entry is presented only after a cycle with nothing from the AXI ports to the queues
  logic pipeline_idle;

  assign pipeline_idle = host_pwr_idle && map_pwr_idle && sched_pwr_idle && !host_pwr_wake;

  a_pde_idle : assert property (
    pwr_sched_cmd.valid && (pwr_sched_cmd.op == LMC_ROW_PDE) |-> $past(pipeline_idle)
  ) else $error("PDE presented with a request between the AXI ports and the queues");

  a_sre_idle : assert property (
    pwr_sched_cmd.valid && (pwr_sched_cmd.op == LMC_ROW_SRE) && !$past(cfg.power.sr_request)
    |-> $past(pipeline_idle)
  ) else $error("idle SRE presented with a request between the AXI ports and the queues");

  a_entry_not_on_wake : assert property (
    pwr_sched_cmd.valid && sched_pwr_ready && (pwr_sched_cmd.op == LMC_ROW_PDE) |-> !host_pwr_wake
  ) else $error("PDE accepted in a cycle with an AXI address valid");

  a_yield_kind : assert property (
    pwr_sched_yield |-> pwr_sched_cmd.valid
                        && ((pwr_sched_cmd.op == LMC_ROW_PDE) || (pwr_sched_cmd.op == LMC_ROW_SRE))
  ) else $error("yield flag without an entry command");

  a_no_entry_when_blocked : assert property ((block_q && seq_pwr_block) |-> !entry_request)
    else $error("power-state entry requested while the sequencer owns the stack");

  a_quiesce_for_sre : assert property (
    pwr_sched_quiesce |-> !bank_pwr_powerdown && !bank_pwr_selfrefresh
  ) else $error("quiesce requested in a power state");

  // Active only out of power-down with no power command presented. Self-refresh
  // seen while active must be the sequencer's own.
  a_active_awake : assert property (
    pwr_all_active |-> !bank_pwr_powerdown && !pwr_sched_cmd.valid
  ) else $error("power unit active in power-down or with a command presented");

  a_active_selfrefresh : assert property (pwr_all_active && bank_pwr_selfrefresh |-> seq_pwr_block)
    else $error("self-refresh outside a switch while the power unit is active");

  a_state_code : assert property (pwr_regs_state != 2'd3)
    else $error("invalid power state code");

endmodule

bind lmc_refresh_power lmc_refresh_power_checker #(
  .LAYERS_MAX (LAYERS_MAX)
) u_lmc_refresh_power_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .cfg                  (cfg),
  .init_all_done        (init_all_done),
  .init_pwr_training    (init_pwr_training),
  .host_pwr_wake        (host_pwr_wake),
  .host_pwr_idle        (host_pwr_idle),
  .map_pwr_idle         (map_pwr_idle),
  .sched_pwr_idle       (sched_pwr_idle),
  .bank_pwr_powerdown   (bank_pwr_powerdown),
  .bank_pwr_selfrefresh (bank_pwr_selfrefresh),
  .seq_pwr_block        (seq_pwr_block),
  .ref_sched_req        (ref_sched_req),
  .pwr_sched_cmd        (pwr_sched_cmd),
  .sched_pwr_ready      (sched_pwr_ready),
  .pwr_sched_yield      (pwr_sched_yield),
  .pwr_sched_quiesce    (pwr_sched_quiesce),
  .pwr_all_active       (pwr_all_active),
  .pwr_regs_debt        (pwr_regs_debt),
  .pwr_regs_state       (pwr_regs_state)
);

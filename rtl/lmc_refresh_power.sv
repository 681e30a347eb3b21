// Refresh and power states

module lmc_refresh_power
  import lmc_pkg::*;
#(
  parameter int unsigned LAYERS_MAX = LMC_LAYERS_MAX,
  parameter int unsigned BANKS_PER_LAYER = LMC_BANKS_PER_LAYER
) (
  input logic                               clk,
  input logic                               rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // Only the boot, power and tREFI fields are read here
  input lmc_cfg_t                           cfg,
  // verilator lint_on UNUSEDSIGNAL
  input logic                               init_all_done,
  input logic [1:0]                         phy_pwr_temp_rate,
  input logic                               host_pwr_wake,
  input logic                               host_pwr_idle,
  input logic                               map_pwr_idle,
  input logic                               sched_pwr_idle,
  // verilator lint_off UNUSEDSIGNAL
  // Only refresh commands are counted
  input lmc_cmd_issue_t                     sched_all_cmd,
  // verilator lint_on UNUSEDSIGNAL
  input logic                               bank_pwr_powerdown,
  input logic                               bank_pwr_selfrefresh,
  input logic                               seq_pwr_block,
  input logic                               seq_sched_quiesce,
  input logic                               init_sched_quiesce,
  input logic                               init_pwr_training,
  output logic                              pwr_init_debt_clear,
  output lmc_ref_req_t [LMC_LAYERS_MAX-1:0] ref_sched_req,
  output lmc_row_cmd_t                      pwr_sched_cmd,
  input logic                               sched_pwr_ready,
  output logic                              pwr_sched_quiesce,
  output logic                              pwr_sched_yield,
  output logic                              pwr_all_active,
  output logic [LMC_LAYERS_MAX-1:0][4:0]    pwr_regs_debt,
  output logic [1:0]                        pwr_regs_state
);

  localparam int unsigned BANK_SHIFT = $clog2(BANKS_PER_LAYER);
  localparam int unsigned DEBT_W     = 5;
  localparam int unsigned SUM_W      = 8;

  // Debt limits in refreshes.
  // A refresh is forced from a debt of 5, three refreshes short of the limit
  // of 8. Only a refresh forced by the tick to 5, or below it, serves the
  // requests that would pass the age cap during the refresh first, and only
  // until the debt reaches 7, so two intervals are left for the precharge and
  // the refresh. From a debt of 6 the bank after the pointer is held as well,
  // because its refresh is forced next.
  localparam logic signed [SUM_W-1:0] DEBT_OWED  = 1;
  localparam logic signed [SUM_W-1:0] DEBT_FORCE = 5;
  localparam logic signed [SUM_W-1:0] DEBT_HOLD  = 6;
  localparam logic signed [SUM_W-1:0] DEBT_SERVE = 6;
  localparam logic signed [SUM_W-1:0] DEBT_FLOOR = -8;
  localparam logic signed [SUM_W-1:0] TRAIN_AHEAD = -2;
  localparam logic signed [SUM_W-1:0] DEBT_TOP   = 15;

  // Debt every layer is pulled down to before any SRE, and by a timing-set
  // switch again before its mode-register writes. At the quarter interval the
  // per-bank debt can rise by 3 while SRE waits for the last refresh and by 5
  // during tXS, so a layer at -4 leaves tXS below the forced threshold. An
  // all-bank interval is longer than tRFCab and tXS together, so paying the
  // owed refreshes is enough there.
  localparam logic signed [SUM_W-1:0] SWITCH_AHEAD_PB = -4;
  localparam logic signed [SUM_W-1:0] SWITCH_AHEAD_AB = 0;

  // Refresh interval.
  // Every layer counts the same interval and pauses together, so one timer
  // serves them all. The length is taken from the rate, the mode and the
  // active set in the first cycle of each interval and held to its end, so an
  // interval that runs across a commit of ALL_BANK or a timing-set switch ends
  // at its old length.
  logic        refresh_on;
  logic        timer_run;
  logic        interval_start;
  logic [2:0]  interval_shift;
  logic [15:0] interval_new;
  logic [15:0] interval_q;
  logic [15:0] interval;
  logic [15:0] interval_last;
  logic [15:0] elapsed_q;
  logic        tick;

  assign refresh_on     = init_all_done && cfg.power.refresh_enable;
  assign timer_run      = refresh_on && !bank_pwr_selfrefresh;
  assign interval_start = (elapsed_q == '0);
  assign interval_shift = 3'(cfg.power.all_bank ? 0 : BANK_SHIFT)
                          + ((phy_pwr_temp_rate == 2'd0) ? 3'd0 : (phy_pwr_temp_rate == 2'd1) ? 3'd1 : 3'd2);
  assign interval_new   = cfg.timing[cfg.timing_sel].t_refi >> interval_shift;
  assign interval       = interval_start ? interval_new : interval_q;
  assign interval_last  = (interval == '0) ? '0 : interval - 16'd1;
  assign tick           = timer_run && (elapsed_q >= interval_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_q <= '0;
    end else if (interval_start) begin
      interval_q <= interval_new;
    end
  end

  // Hold the count while refresh is off or the stack refreshes itself
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q <= '0;
    end else if (tick) begin
      elapsed_q <= '0;
    end else if (timer_run) begin
      elapsed_q <= elapsed_q + 16'd1;
    end
  end

  // Refresh commands per layer, per-bank and all-bank
  logic [LAYERS_MAX-1:0]                 layer_used;
  logic [LAYERS_MAX-1:0][SUM_W-1:0]      layer_paid;
  logic [LAYERS_MAX-1:0]                 layer_refpb;
  logic [LAYERS_MAX-1:0][LMC_BANK_W-1:0] layer_refpb_bank;

  for (genvar l = 0; l < LAYERS_MAX; l++) begin : g_paid
    always_comb begin
      layer_paid[l]       = '0;
      layer_refpb[l]      = 1'b0;
      layer_refpb_bank[l] = '0;
      for (int p = 0; p < 2; p++) begin
        logic        hit;
        lmc_row_op_e op;
        op  = sched_all_cmd.row[p].op;
        hit = sched_all_cmd.row[p].valid
              && (cfg.boot.merged ? (l == 0) && (p == 0)
                  : (sched_all_cmd.row[p].all_layers
                     || (sched_all_cmd.row[p].layer == LMC_LAYER_W'(l))));
        if (hit && (op == LMC_ROW_REFPB)) begin
          layer_paid[l]       = layer_paid[l] + SUM_W'(1);
          layer_refpb[l]      = 1'b1;
          layer_refpb_bank[l] = sched_all_cmd.row[p].bank;
        end else if (hit && (op == LMC_ROW_REFAB)) begin
          layer_paid[l] = layer_paid[l] + (cfg.power.all_bank ? SUM_W'(1)
                                                              : SUM_W'(BANKS_PER_LAYER));
        end
      end
    end

    assign layer_used[l] = cfg.boot.merged ? (l == 0) : (l < (1 << cfg.boot.layers_log2));
  end

  // Debt and bank pointer per layer
  logic                                  idle_now;
  logic                                  sr_fill_go;
  logic [LAYERS_MAX-1:0]                 owed_next;
  logic [LAYERS_MAX-1:0]                 forced_next;
  logic [LAYERS_MAX-1:0]                 sr_behind;
  logic [LAYERS_MAX-1:0]                 layer_clear;
  logic [LAYERS_MAX-1:0][DEBT_W-1:0]     debt_q;

  // Judge idleness over every place a request can be, from the AXI ports to the queues
  assign idle_now = sched_pwr_idle && host_pwr_idle && map_pwr_idle && !host_pwr_wake;

  for (genvar l = 0; l < LAYERS_MAX; l++) begin : g_layer
    logic signed [SUM_W-1:0] debt_wide;
    logic signed [SUM_W-1:0] debt_sum;
    logic signed [SUM_W-1:0] debt_next;
    logic signed [SUM_W-1:0] debt_now;
    logic                    debt_en;
    logic [LMC_BANK_W-1:0]   pointer_q;
    logic [LMC_BANK_W-1:0]   pointer_next;
    logic                    pull_in;
    logic                    train_fill;
    logic                    ahead_fill;
    logic                    train_ahead_d;
    logic                    train_ahead_q;
    logic                    valid_d;
    logic                    forced_d;
    logic                    serve_d;
    logic                    hold_d;

    // Add the tick, subtract refreshes, clamp to the register range
    assign debt_wide = {{(SUM_W - DEBT_W){debt_q[l][DEBT_W-1]}}, debt_q[l]};
    assign debt_sum  = debt_wide + {{(SUM_W - 1){1'b0}}, tick} - layer_paid[l];

    always_comb begin
      if (debt_sum < DEBT_FLOOR) begin
        debt_next = DEBT_FLOOR;
      end else if (debt_sum > DEBT_TOP) begin
        debt_next = DEBT_TOP;
      end else begin
        debt_next = debt_sum;
      end
    end

    // The REFAB that ends initialization comes before init_all_done, so the
    // debt starts from zero rather than from a pull-in. Refreshes count while
    // REFRESH.ENABLE is clear too, because forced ones still issue then.
    assign debt_en = layer_used[l] && init_all_done && (tick || (layer_paid[l] != '0));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        debt_q[l] <= '0;
      end else if (debt_en) begin
        debt_q[l] <= DEBT_W'(debt_next);
      end
    end

    // Advance the round-robin pointer past every REFPB
    assign pointer_next = !layer_refpb[l] ? pointer_q
                        : (layer_refpb_bank[l] == LMC_BANK_W'(BANKS_PER_LAYER - 1)) ? '0
                        : layer_refpb_bank[l] + LMC_BANK_W'(1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pointer_q <= '0;
      end else if (layer_refpb[l]) begin
        pointer_q <= pointer_next;
      end
    end

    // Request owed refreshes always and pulled-in ones only while idle. A
    // forced refresh stays requested while REFRESH.ENABLE is clear, so that no
    // debt above 4 waits for the timers to run again.
    assign debt_now       = debt_en ? debt_next : debt_wide;
    assign owed_next[l]   = refresh_on && layer_used[l] && (debt_now >= DEBT_OWED);
    assign forced_next[l] = init_all_done && layer_used[l] && (debt_now >= DEBT_FORCE);
    assign pull_in        = refresh_on && layer_used[l] && idle_now && !init_sched_quiesce
                            && (debt_now > DEBT_FLOOR);

    // Pull each layer in to TRAIN_AHEAD once while the channel quiesces for training.
    // Paying only the owed refresh lets every later tick start another REFPB, and with
    // the layers' intervals out of phase some bank is then always refreshing, so the
    // stack is never idle with the debt clear.
    assign train_fill = refresh_on && layer_used[l] && init_sched_quiesce && !train_ahead_q
                        && (debt_now > TRAIN_AHEAD);

    assign train_ahead_d = init_sched_quiesce && (train_ahead_q || (debt_now <= TRAIN_AHEAD));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        train_ahead_q <= 1'b0;
      end else if (train_ahead_d != train_ahead_q) begin
        train_ahead_q <= train_ahead_d;
      end
    end

    // Pull each layer in while a switch holds the quiesce or before the unit's own SRE
    assign sr_behind[l] = refresh_on && layer_used[l]
                          && (debt_now > (cfg.power.all_bank ? SWITCH_AHEAD_AB : SWITCH_AHEAD_PB));
    assign ahead_fill  = sr_behind[l] && (seq_sched_quiesce || sr_fill_go);

    // Force refreshes under the training and switch quiesces, because the scheduler issues
    // only forced ones then. Hold every request while the PHY trains, because no command may
    // reach the stack then.
    assign valid_d  = (owed_next[l] || forced_next[l] || pull_in || train_fill || ahead_fill)
                      && !init_pwr_training;
    assign forced_d = (forced_next[l] || (init_sched_quiesce && owed_next[l])
                       || (init_sched_quiesce && train_fill) || ahead_fill)
                      && !init_pwr_training;

    // Serve the snapshot only for a request that becomes forced from a debt below 5, which
    // leaves four whole intervals before 9. A request raised again at a higher debt, after
    // training, may start late in an interval and serves nothing first.
    assign serve_d = forced_d && (debt_now <= DEBT_SERVE)
                     && (ref_sched_req[l].serve || (!ref_sched_req[l].forced && (debt_wide < DEBT_FORCE)));
    assign hold_d  = forced_d && (debt_now >= DEBT_HOLD);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_sched_req[l] <= '0;
      end else begin
        ref_sched_req[l].valid     <= valid_d;
        ref_sched_req[l].forced    <= forced_d;
        ref_sched_req[l].serve     <= serve_d;
        ref_sched_req[l].hold_next <= hold_d;
        ref_sched_req[l].bank      <= pointer_next;
      end
    end

    // Debt paid off and nothing requested, as training requires
    assign layer_clear[l] = !layer_used[l]
                            || ((!refresh_on || debt_wide[SUM_W-1] || (debt_wide == '0))
                                && !ref_sched_req[l].valid);

    assign pwr_regs_debt[l] = debt_q[l];
  end

  for (genvar l = LAYERS_MAX; l < LMC_LAYERS_MAX; l++) begin : g_absent
    assign ref_sched_req[l] = '0;
    assign pwr_regs_debt[l] = '0;
  end

  assign pwr_init_debt_clear = &layer_clear;

  // Count consecutive idle cycles
  logic [15:0] idle_count_q;
  logic [15:0] idle_count_next;

  assign idle_count_next = !idle_now ? '0
                         : (idle_count_q == 16'hffff) ? idle_count_q : idle_count_q + 16'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count_q <= '0;
    end else if (idle_now || (idle_count_q != '0)) begin
      idle_count_q <= idle_count_next;
    end
  end

  // Entry and exit conditions
  logic others_own;
  logic forced_any;
  logic sr_hold;
  logic pd_go;
  logic sr_go;
  logic pd_leave;
  logic sr_leave;

  assign others_own = seq_pwr_block || seq_sched_quiesce || init_sched_quiesce || !init_all_done;
  assign forced_any = |forced_next;
  assign sr_hold    = cfg.power.sr_request && init_all_done;
  assign sr_go      = !others_own && !forced_any
                      && (sr_hold || (cfg.power.sr_enable && idle_now
                                      && (idle_count_next >= cfg.power.sr_idle)));
  assign pd_go      = cfg.power.pd_enable && idle_now && !others_own && !forced_any
                      && (idle_count_next >= 16'(cfg.power.pd_idle));

  // Leave power-down for traffic, a forced refresh, another owner or self-refresh
  assign pd_leave = !idle_now || forced_any || !cfg.power.pd_enable || others_own || sr_go;

  // Leave self-refresh for another owner, or for traffic unless software holds it
  assign sr_leave = others_own || (!sr_hold && (!idle_now || !cfg.power.sr_enable));

  // Power state machine
  typedef enum logic [3:0] {
    PWR_ACTIVE,
    PWR_PDE_ASK,
    PWR_PDE_SENT,
    PWR_PDX_ASK,
    PWR_PDX_SENT,
    PWR_SRE_ASK,
    PWR_SRE_SENT,
    PWR_SELFREFRESH,
    PWR_SRX_ASK,
    PWR_SRX_SENT
  } pwr_state_e;

  pwr_state_e state_q;
  pwr_state_e state_d;
  logic       stack_awake;
  logic       chan_pdx;

  assign stack_awake = !bank_pwr_powerdown && !bank_pwr_selfrefresh;
  assign chan_pdx    = sched_all_cmd.row[0].valid && (sched_all_cmd.row[0].op == LMC_ROW_PDX);

  // Force refreshes ahead of the unit's own SRE. The stack holds the debt in
  // self-refresh, but the timers run again through tXS, which spans more than
  // four quarter-rate intervals.
  assign sr_fill_go = (state_q == PWR_ACTIVE) && stack_awake && sr_go;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      PWR_ACTIVE: begin
        if (stack_awake && sr_go && !(|sr_behind)) begin
          state_d = PWR_SRE_ASK;
        end else if (stack_awake && pd_go && !sr_go) begin
          state_d = PWR_PDE_ASK;
        end
      end

      // Withdraw an entry request that has not been taken when its reason goes away
      PWR_PDE_ASK: begin
        if (sched_pwr_ready) begin
          state_d = PWR_PDE_SENT;
        end else if (!pd_go || sr_go) begin
          state_d = PWR_ACTIVE;
        end
      end

      // Stay until the bank engine reports power-down, which has no other copy. The
      // scheduler issues PDX on its own for a host wake, so any PDX ends power-down.
      PWR_PDE_SENT: begin
        if (chan_pdx) begin
          state_d = PWR_PDX_SENT;
        end else if (bank_pwr_powerdown && pd_leave) begin
          state_d = PWR_PDX_ASK;
        end
      end
      PWR_PDX_ASK: begin
        if (sched_pwr_ready || chan_pdx) begin
          state_d = PWR_PDX_SENT;
        end
      end
      PWR_PDX_SENT: begin
        if (!bank_pwr_powerdown) begin
          state_d = PWR_ACTIVE;
        end
      end
      PWR_SRE_ASK: begin
        if (sched_pwr_ready) begin
          state_d = PWR_SRE_SENT;
        end else if (!sr_go) begin
          state_d = PWR_ACTIVE;
        end
      end
      PWR_SRE_SENT: begin
        if (bank_pwr_selfrefresh) begin
          state_d = sr_leave ? PWR_SRX_ASK : PWR_SELFREFRESH;
        end
      end
      PWR_SELFREFRESH: begin
        if (sr_leave) begin
          state_d = PWR_SRX_ASK;
        end
      end
      PWR_SRX_ASK: begin
        if (sched_pwr_ready) begin
          state_d = PWR_SRX_SENT;
        end
      end
      PWR_SRX_SENT: begin
        if (!bank_pwr_selfrefresh) begin
          state_d = PWR_ACTIVE;
        end
      end
      default: begin
        state_d = PWR_ACTIVE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PWR_ACTIVE;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  // Decode the command request from the next state
  lmc_row_cmd_t pwr_cmd_d;
  lmc_row_cmd_t pwr_cmd_q;

  always_comb begin
    pwr_cmd_d            = '0;
    pwr_cmd_d.all_layers = 1'b1;
    unique case (state_d)
      PWR_PDE_ASK: begin
        pwr_cmd_d.valid = 1'b1;
        pwr_cmd_d.op    = LMC_ROW_PDE;
      end
      PWR_PDX_ASK: begin
        pwr_cmd_d.valid = 1'b1;
        pwr_cmd_d.op    = LMC_ROW_PDX;
      end
      PWR_SRE_ASK: begin
        pwr_cmd_d.valid = 1'b1;
        pwr_cmd_d.op    = LMC_ROW_SRE;
      end
      PWR_SRX_ASK: begin
        pwr_cmd_d.valid = 1'b1;
        pwr_cmd_d.op    = LMC_ROW_SRX;
      end
      default: begin
        pwr_cmd_d.op = LMC_ROW_NOP;
      end
    endcase
  end

  // Follow self-refresh as the bank engine will see it next cycle
  logic chan_sre;
  logic chan_srx;
  logic selfrefresh_next;

  assign chan_sre         = sched_all_cmd.row[0].valid && (sched_all_cmd.row[0].op == LMC_ROW_SRE);
  assign chan_srx         = sched_all_cmd.row[0].valid && (sched_all_cmd.row[0].op == LMC_ROW_SRX);
  assign selfrefresh_next = chan_sre || (bank_pwr_selfrefresh && !chan_srx);

  // Register the command, the quiesce until self-refresh entry is seen, and the active state
  logic quiesce_q;
  logic active_q;
  logic yield_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_cmd_q <= '0;
      quiesce_q <= 1'b0;
      active_q  <= 1'b1;
      yield_q   <= 1'b0;
    end else begin
      pwr_cmd_q <= pwr_cmd_d;
      quiesce_q <= (state_d == PWR_SRE_ASK) || ((state_d == PWR_SRE_SENT) && !selfrefresh_next);
      active_q  <= (state_d == PWR_ACTIVE);
      yield_q   <= (state_d == PWR_PDE_ASK) || ((state_d == PWR_SRE_ASK) && !sr_hold);
    end
  end

  // An idle entry was decided a cycle before it is presented, so the scheduler
  // withholds it in a cycle with an AXI address valid, and the next state leaves it
  assign pwr_sched_cmd     = pwr_cmd_q;
  assign pwr_sched_yield   = yield_q;
  assign pwr_sched_quiesce = quiesce_q;
  assign pwr_all_active    = active_q;

  // Report the power state
  assign pwr_regs_state = bank_pwr_selfrefresh ? 2'd2 : bank_pwr_powerdown ? 2'd1 : 2'd0;

endmodule

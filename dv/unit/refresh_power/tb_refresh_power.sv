// Refresh and power unit testbench

module tb_refresh_power;

  import lmc_pkg::*;

  parameter int unsigned LAYERS_MAX      = LMC_LAYERS_MAX;
  parameter int unsigned BANKS_PER_LAYER = LMC_BANKS_PER_LAYER;
  parameter int unsigned SEED            = 1;

  localparam int DEBT_LIMIT = 8;
  localparam int DEBT_FORCE = 5;
  localparam int DEBT_HOLD  = 6;
  localparam int DEBT_SERVE = 6;
  localparam int DEBT_FLOOR = -8;

  // Debt a switch quiesce pulls each layer down to, per-bank and all-bank
  localparam int SWITCH_AHEAD_PB = -4;
  localparam int SWITCH_AHEAD_AB = 0;

  // Reference power states
  typedef enum int {
    M_ACTIVE,
    M_PDE_ASK,
    M_PDE_SENT,
    M_POWERDOWN,
    M_PDX_ASK,
    M_PDX_SENT,
    M_SRE_ASK,
    M_SRE_SENT,
    M_SELFREFRESH,
    M_SRX_ASK,
    M_SRX_SENT
  } model_state_e;

  // Ways the scheduler model serves refresh requests
  typedef enum int {
    SERVE_ALL,
    SERVE_FORCED,
    SERVE_NONE
  } serve_e;

  // Clock, reset and DUT
  logic                              clk;
  logic                              rst_n;
  lmc_cfg_t                          cfg;
  logic                              init_all_done;
  logic [1:0]                        phy_temp_rate;
  logic [1:0]                        phy_pwr_temp_rate;
  logic                              host_pwr_wake;
  logic                              host_pwr_idle;
  logic                              map_pwr_idle;
  logic                              sched_pwr_idle;
  lmc_cmd_issue_t                    sched_all_cmd;
  logic                              bank_pwr_powerdown;
  logic                              bank_pwr_selfrefresh;
  logic                              seq_pwr_block;
  logic                              seq_sched_quiesce;
  logic                              init_sched_quiesce;
  logic                              init_pwr_training;
  logic                              pwr_init_debt_clear;
  lmc_ref_req_t [LMC_LAYERS_MAX-1:0] ref_sched_req;
  lmc_row_cmd_t                      pwr_sched_cmd;
  logic                              pwr_sched_yield;
  logic                              pwr_all_active;
  logic                              sched_pwr_ready;
  logic                              pwr_sched_quiesce;
  logic [LMC_LAYERS_MAX-1:0][4:0]    pwr_regs_debt;
  logic [1:0]                        pwr_regs_state;

  lmc_refresh_power #(
    .LAYERS_MAX      (LAYERS_MAX),
    .BANKS_PER_LAYER (BANKS_PER_LAYER)
  ) u_dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg                  (cfg),
    .init_all_done        (init_all_done),
    .phy_pwr_temp_rate    (phy_pwr_temp_rate),
    .host_pwr_wake        (host_pwr_wake),
    .host_pwr_idle        (host_pwr_idle),
    .map_pwr_idle         (map_pwr_idle),
    .sched_pwr_idle       (sched_pwr_idle),
    .sched_all_cmd        (sched_all_cmd),
    .bank_pwr_powerdown   (bank_pwr_powerdown),
    .bank_pwr_selfrefresh (bank_pwr_selfrefresh),
    .seq_pwr_block        (seq_pwr_block),
    .seq_sched_quiesce    (seq_sched_quiesce),
    .init_sched_quiesce   (init_sched_quiesce),
    .init_pwr_training    (init_pwr_training),
    .pwr_init_debt_clear  (pwr_init_debt_clear),
    .ref_sched_req        (ref_sched_req),
    .pwr_sched_cmd        (pwr_sched_cmd),
    .pwr_sched_yield      (pwr_sched_yield),
    .sched_pwr_ready      (sched_pwr_ready),
    .pwr_sched_quiesce    (pwr_sched_quiesce),
    .pwr_all_active       (pwr_all_active),
    .pwr_regs_debt        (pwr_regs_debt),
    .pwr_regs_state       (pwr_regs_state)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stimulus written by the phases at the falling edge
  logic   stim_done;
  logic   stim_idle;
  logic   stim_host_idle;
  logic   stim_map_idle;
  logic   stim_wake;
  logic   stim_block;
  logic   stim_seq_quiesce;
  logic   stim_init_quiesce;
  logic   stim_training;
  logic   [1:0] stim_rate;
  serve_e serve;
  int     forced_wait_max;
  int     long_wait_max;
  int     serve_wait_max;
  int     polite_percent;
  int     accept_percent;
  int     refab_percent;
  bit     inject_refab;

  // Scheduler model state
  lmc_cmd_issue_t next_cmd;
  bit             running;
  longint         now;
  longint         forced_seen[LAYERS_MAX];
  longint         forced_due[LAYERS_MAX];
  bit             forced_prev[LAYERS_MAX];
  int             residency;

  // Reference model state
  longint       model_elapsed;
  int           model_debt[LAYERS_MAX];
  int           model_before[LAYERS_MAX];
  int           model_pointer[LAYERS_MAX];
  int           model_rate;
  int           model_interval;
  int           model_idle_count;
  model_state_e model_state;
  bit           model_valid[LAYERS_MAX];
  bit           model_ahead[LAYERS_MAX];
  bit           model_forced[LAYERS_MAX];
  bit           model_serve[LAYERS_MAX];
  bit           model_hold[LAYERS_MAX];
  int           model_bank[LAYERS_MAX];
  int           model_ticks;
  int           dut_ticks;
  int           last_debt0;
  int           last_paid0;
  bit           yield_sr_hold_q;

  // Results
  int unsigned errors;
  int unsigned checks;
  int          max_debt;
  int          min_debt;

  // Drive inputs from the stimulus at the rising edge
  always @(posedge clk) begin
    if (!rst_n) begin
      sched_all_cmd        <= '0;
      bank_pwr_powerdown   <= 1'b0;
      bank_pwr_selfrefresh <= 1'b0;
    end else begin
      sched_all_cmd <= next_cmd;

      // Track the power state as the timing engine does
      if (sched_all_cmd.row[0].valid && (sched_all_cmd.row[0].op == LMC_ROW_PDE)) begin
        bank_pwr_powerdown <= 1'b1;
      end else if (sched_all_cmd.row[0].valid && (sched_all_cmd.row[0].op == LMC_ROW_PDX)) begin
        bank_pwr_powerdown <= 1'b0;
      end
      if (sched_all_cmd.row[0].valid && (sched_all_cmd.row[0].op == LMC_ROW_SRE)) begin
        bank_pwr_selfrefresh <= 1'b1;
      end else if (sched_all_cmd.row[0].valid && (sched_all_cmd.row[0].op == LMC_ROW_SRX)) begin
        bank_pwr_selfrefresh <= 1'b0;
      end
    end
    init_all_done      <= stim_done;
    sched_pwr_idle     <= stim_idle;
    host_pwr_idle      <= stim_host_idle;
    map_pwr_idle       <= stim_map_idle;
    host_pwr_wake      <= stim_wake;
    seq_pwr_block      <= stim_block;
    seq_sched_quiesce  <= stim_seq_quiesce;
    init_sched_quiesce <= stim_init_quiesce;
    init_pwr_training  <= stim_init_quiesce && stim_training;
    phy_temp_rate      <= stim_rate;

    // Stand in for the boundary register of the PHY interface
    phy_pwr_temp_rate  <= phy_temp_rate;
  end

  function automatic int layer_count();
    return cfg.boot.merged ? 1 : (1 << cfg.boot.layers_log2);
  endfunction

  function automatic int signed_debt(int layer);
    return int'(signed'(pwr_regs_debt[layer]));
  endfunction

  function automatic int switch_ahead();
    return cfg.power.all_bank ? SWITCH_AHEAD_AB : SWITCH_AHEAD_PB;
  endfunction

  // Interval of one debt unit
  function automatic int interval_now(int rate);
    int shift;
    shift = (cfg.power.all_bank ? 0 : $clog2(BANKS_PER_LAYER)) + ((rate > 2) ? 2 : rate);
    return int'(cfg.timing[cfg.timing_sel].t_refi) >> shift;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", now, text);
    end
  endfunction

  // A PDX from any source ends power-down
  function automatic bit pdx_issued();
    return sched_all_cmd.row[0].valid && (sched_all_cmd.row[0].op == LMC_ROW_PDX);
  endfunction

  // Compare the DUT with the reference model
  function automatic void check_outputs();
    bit expect_yield;
    bit expect_valid;
    lmc_row_op_e expect_op;
    bit expect_quiesce;
    bit expect_clear;
    expect_clear = 1'b1;
    for (int l = 0; l < LMC_LAYERS_MAX; l++) begin
      bit used;
      used = (l < LAYERS_MAX) && (l < layer_count());
      if (!used) begin
        if (ref_sched_req[l].valid || (pwr_regs_debt[l] != '0)) begin
          fail($sformatf("unused layer %0d is active", l));
        end
        continue;
      end
      if ((init_all_done && cfg.power.refresh_enable && (model_debt[l] > 0)) || model_valid[l]) begin
        expect_clear = 1'b0;
      end
      if (signed_debt(l) != model_debt[l]) begin
        fail($sformatf("layer %0d debt %0d, expected %0d", l, signed_debt(l), model_debt[l]));
      end
      if ((ref_sched_req[l].valid !== model_valid[l]) || (ref_sched_req[l].forced !== model_forced[l])
          || (ref_sched_req[l].serve !== model_serve[l]) || (ref_sched_req[l].hold_next !== model_hold[l])
          || (int'(ref_sched_req[l].bank) != model_bank[l])) begin
        fail($sformatf("layer %0d valid/forced/serve/hold/bank %0b/%0b/%0b/%0b/%0d, expected %0b/%0b/%0b/%0b/%0d",
                       l, ref_sched_req[l].valid, ref_sched_req[l].forced, ref_sched_req[l].serve,
                       ref_sched_req[l].hold_next, ref_sched_req[l].bank, model_valid[l], model_forced[l],
                       model_serve[l], model_hold[l], model_bank[l]));
      end
      if (l == 0) begin
        dut_ticks += signed_debt(0) - last_debt0 + last_paid0;
        last_debt0 = signed_debt(0);
      end
      if (signed_debt(l) > max_debt) max_debt = signed_debt(l);
      if (signed_debt(l) < min_debt) min_debt = signed_debt(l);
      checks++;
    end
    if (pwr_init_debt_clear !== expect_clear) begin
      fail($sformatf("debt clear %0b, expected %0b", pwr_init_debt_clear, expect_clear));
    end

    // Expected command request
    expect_valid = 1'b1;
    expect_op    = LMC_ROW_NOP;
    unique case (model_state)
      M_PDE_ASK: expect_op = LMC_ROW_PDE;
      M_PDX_ASK: expect_op = LMC_ROW_PDX;
      M_SRE_ASK: expect_op = LMC_ROW_SRE;
      M_SRX_ASK: expect_op = LMC_ROW_SRX;
      default:   expect_valid = 1'b0;
    endcase

    // An idle entry gives way to an AXI address valid in the scheduler
    expect_yield = (expect_op == LMC_ROW_PDE)
                   || ((expect_op == LMC_ROW_SRE) && !yield_sr_hold_q);
    expect_quiesce = (model_state == M_SRE_ASK)
                     || ((model_state == M_SRE_SENT) && !bank_pwr_selfrefresh);
    if ((pwr_sched_cmd.valid !== expect_valid)
        || (expect_valid && (pwr_sched_cmd.op != expect_op))) begin
      fail($sformatf("power command %0b/%0d, expected %0b/%0d", pwr_sched_cmd.valid,
                     pwr_sched_cmd.op, expect_valid, expect_op));
    end
    if (pwr_sched_yield !== expect_yield) begin
      fail($sformatf("yield flag %0b with command %0d, expected %0b", pwr_sched_yield, expect_op,
                     expect_yield));
    end
    if (pwr_all_active !== (model_state == M_ACTIVE)) begin
      fail($sformatf("active flag %0b in model state %0d", pwr_all_active, model_state));
    end
    if (pwr_sched_quiesce !== expect_quiesce) begin
      fail($sformatf("quiesce %0b, expected %0b", pwr_sched_quiesce, expect_quiesce));
    end
    if (pwr_regs_state != (bank_pwr_selfrefresh ? 2'd2 : bank_pwr_powerdown ? 2'd1 : 2'd0)) begin
      fail("power state register disagrees with the stack state");
    end
    checks++;
  endfunction

  // Advance the reference model over the current cycle
  function automatic void model_step();
    bit refresh_on;
    bit timer_run;
    bit tick;
    int interval;
    bit idle_now;
    bit others_own;
    bit forced_any;
    bit sr_go;
    bit pd_go;
    bit sr_hold;
    bit pd_leave;
    bit sr_leave;
    bit wake;
    bit awake;
    bit sr_fill;
    bit sr_ahead;

    // Refresh timer, paused in self-refresh, length fixed as an interval starts
    refresh_on = init_all_done && cfg.power.refresh_enable;
    timer_run  = refresh_on && !bank_pwr_selfrefresh;
    if (model_elapsed == 0) begin
      model_interval = interval_now(model_rate);
    end
    interval = model_interval;
    if (interval < 1) interval = 1;
    tick = timer_run && (model_elapsed + 1 >= longint'(interval));
    if (tick) begin
      model_elapsed = 0;
    end else if (timer_run) begin
      model_elapsed++;
    end
    model_rate = int'(phy_temp_rate);
    if (tick) model_ticks++;

    // Debt, pointer and requests per layer. Refreshes count from the end of initialization,
    // with REFRESH.ENABLE clear too.
    idle_now   = sched_pwr_idle && host_pwr_idle && map_pwr_idle && !host_pwr_wake;
    forced_any = 1'b0;
    for (int l = 0; l < layer_count(); l++) begin
      int paid;
      paid = 0;
      model_before[l] = model_debt[l];
      for (int p = 0; p < 2; p++) begin
        lmc_row_cmd_t cmd;
        bit           hit;
        cmd = sched_all_cmd.row[p];
        hit = cmd.valid && (cfg.boot.merged ? (p == 0)
                            : (cmd.all_layers || (int'(cmd.layer) == l)));
        if (hit && (cmd.op == LMC_ROW_REFPB)) begin
          paid++;
          model_pointer[l] = (int'(cmd.bank) + 1) % BANKS_PER_LAYER;
        end else if (hit && (cmd.op == LMC_ROW_REFAB)) begin
          paid += cfg.power.all_bank ? 1 : BANKS_PER_LAYER;
        end
      end
      if (!init_all_done) paid = 0;
      if (l == 0) last_paid0 = paid;
      model_debt[l] = model_debt[l] + (tick ? 1 : 0) - paid;
      if (model_debt[l] < DEBT_FLOOR) model_debt[l] = DEBT_FLOOR;
      if (model_debt[l] > 15) model_debt[l] = 15;
      if (init_all_done && (model_debt[l] >= DEBT_FORCE)) forced_any = 1'b1;
    end

    // Idle time and power-state decisions
    model_idle_count = idle_now ? ((model_idle_count < 65535) ? model_idle_count + 1 : 65535) : 0;
    others_own = seq_pwr_block || seq_sched_quiesce || init_sched_quiesce || !init_all_done;
    sr_hold  = cfg.power.sr_request && init_all_done;
    sr_go    = !others_own && !forced_any && (sr_hold || (cfg.power.sr_enable && idle_now
                                           && (model_idle_count >= int'(cfg.power.sr_idle))));
    pd_go    = cfg.power.pd_enable && idle_now && !others_own && !forced_any
               && (model_idle_count >= int'(cfg.power.pd_idle));
    pd_leave = !idle_now || forced_any || !cfg.power.pd_enable || others_own || sr_go;
    sr_leave = others_own || (!sr_hold && (!idle_now || !cfg.power.sr_enable));
    awake    = !bank_pwr_powerdown && !bank_pwr_selfrefresh;
    wake     = pdx_issued();

    // Refresh requests, with the pull-in of the unit's own SRE. A debt of 5 or more stays
    // forced with REFRESH.ENABLE clear. Only a refresh forced from below 5 may serve its
    // snapshot, up to a debt of 6, and from 6 the bank after the pointer is held.
    sr_fill  = (model_state == M_ACTIVE) && awake && sr_go;
    sr_ahead = 1'b1;
    for (int l = 0; l < layer_count(); l++) begin
      bit train_fill;
      bit ahead_fill;
      bit was_forced;
      bit high;
      train_fill      = refresh_on && init_sched_quiesce && !model_ahead[l] && (model_debt[l] > -2);
      model_ahead[l]  = init_sched_quiesce && (model_ahead[l] || (model_debt[l] <= -2));
      ahead_fill      = refresh_on && (seq_sched_quiesce || sr_fill) && (model_debt[l] > switch_ahead());
      high            = init_all_done && (model_debt[l] >= DEBT_FORCE);
      was_forced      = model_forced[l];
      model_valid[l]  = !init_pwr_training
                        && (high || (refresh_on && ((model_debt[l] >= 1) || train_fill || ahead_fill
                            || (idle_now && !init_sched_quiesce && (model_debt[l] > DEBT_FLOOR)))));
      model_forced[l] = !init_pwr_training
                        && (high || (refresh_on && ((init_sched_quiesce && (model_debt[l] >= 1))
                                                    || (init_sched_quiesce && train_fill) || ahead_fill)));
      model_serve[l]  = model_forced[l] && (model_debt[l] <= DEBT_SERVE)
                        && (model_serve[l] || (!was_forced && (model_before[l] < DEBT_FORCE)));
      model_hold[l]   = model_forced[l] && (model_debt[l] >= DEBT_HOLD);
      model_bank[l]   = model_pointer[l];
      if (refresh_on && (model_debt[l] > switch_ahead())) sr_ahead = 1'b0;
    end

    unique case (model_state)
      M_ACTIVE: begin
        if (awake && sr_go && sr_ahead) model_state = M_SRE_ASK;
        else if (awake && pd_go && !sr_go) model_state = M_PDE_ASK;
      end
      M_PDE_ASK: begin
        if (sched_pwr_ready) model_state = M_PDE_SENT;
        else if (!pd_go || sr_go) model_state = M_ACTIVE;
      end
      M_PDE_SENT: begin
        if (wake) model_state = M_PDX_SENT;
        else if (bank_pwr_powerdown) model_state = pd_leave ? M_PDX_ASK : M_POWERDOWN;
      end
      M_POWERDOWN: begin
        if (wake) model_state = M_PDX_SENT;
        else if (pd_leave) model_state = M_PDX_ASK;
      end
      M_PDX_ASK: if (sched_pwr_ready || wake) model_state = M_PDX_SENT;
      M_PDX_SENT: if (!bank_pwr_powerdown) model_state = M_ACTIVE;
      M_SRE_ASK: begin
        if (sched_pwr_ready) model_state = M_SRE_SENT;
        else if (!sr_go) model_state = M_ACTIVE;
      end
      M_SRE_SENT: begin
        if (bank_pwr_selfrefresh) model_state = sr_leave ? M_SRX_ASK : M_SELFREFRESH;
      end
      M_SELFREFRESH: if (sr_leave) model_state = M_SRX_ASK;
      M_SRX_ASK: if (sched_pwr_ready) model_state = M_SRX_SENT;
      default: if (!bank_pwr_selfrefresh) model_state = M_ACTIVE;
    endcase
  endfunction

  // Scheduler model: take power commands and serve refresh requests
  function automatic void schedule();
    bit taken;
    bit port_busy[2];
    next_cmd  = '0;
    taken     = 1'b0;
    port_busy = '{1'b0, 1'b0};

    // Issue PDX for a host wake on the power-down flag, ahead of any power command
    sched_pwr_ready = 1'b0;
    if (bank_pwr_powerdown && host_pwr_wake && !sched_all_cmd.row[0].valid && (residency >= 3)) begin
      next_cmd.row[0].valid      = 1'b1;
      next_cmd.row[0].op         = LMC_ROW_PDX;
      next_cmd.row[0].all_layers = 1'b1;
      taken                      = 1'b1;
    end

    // Accept a power command now and issue it next cycle
    if (!taken && pwr_sched_cmd.valid && !(host_pwr_wake && pwr_sched_yield) &&
        (int'($urandom_range(99)) < accept_percent)) begin
      bit legal;
      unique case (pwr_sched_cmd.op)
        LMC_ROW_PDE: legal = !bank_pwr_powerdown && !bank_pwr_selfrefresh;
        LMC_ROW_SRE: legal = !bank_pwr_powerdown && !bank_pwr_selfrefresh && pwr_sched_quiesce;
        LMC_ROW_PDX: legal = bank_pwr_powerdown && (residency >= 3);
        default:     legal = bank_pwr_selfrefresh && (residency >= 5);
      endcase
      if (legal) begin
        sched_pwr_ready = 1'b1;
        next_cmd.row[0] = pwr_sched_cmd;
        taken           = 1'b1;
      end
    end
    residency = (bank_pwr_powerdown || bank_pwr_selfrefresh) ? residency + 1 : 0;

    // Close initialization with an all-layer REFAB
    if (inject_refab && !taken) begin
      next_cmd.row[0].valid      = 1'b1;
      next_cmd.row[0].op         = LMC_ROW_REFAB;
      next_cmd.row[0].all_layers = 1'b1;
      inject_refab               = 1'b0;
      return;
    end

    // Serve refresh requests when the stack is awake
    if (taken || bank_pwr_powerdown || bank_pwr_selfrefresh) return;
    if (sched_all_cmd.row[0].valid && (sched_all_cmd.row[0].op inside {LMC_ROW_PDE, LMC_ROW_SRE})) begin
      return;
    end
    for (int l = 0; l < layer_count(); l++) begin
      int  port;
      bit  go;
      bit  just_done;
      port = cfg.boot.merged ? 0 : (l % 2);
      if (port_busy[port] || !ref_sched_req[l].valid) continue;

      // Skip a request made stale by this cycle's refresh
      just_done = 1'b0;
      for (int p = 0; p < 2; p++) begin
        if (sched_all_cmd.row[p].valid
            && (sched_all_cmd.row[p].op inside {LMC_ROW_REFPB, LMC_ROW_REFAB})
            && (cfg.boot.merged || (int'(sched_all_cmd.row[p].layer) == l))) begin
          just_done = 1'b1;
        end
      end
      if (just_done) continue;

      // Forced requests wait a chosen delay, polite ones a chance. A request that may serve its
      // snapshot can wait as long as a serve window and a close when it is first forced.
      if (ref_sched_req[l].forced) begin
        if (forced_seen[l] < 0) begin
          forced_seen[l] = now;
          if ((serve_wait_max >= 0) && ref_sched_req[l].serve && !forced_prev[l]) begin
            forced_due[l] = now + longint'($urandom_range(serve_wait_max));
          end else if ((signed_debt(l) <= DEBT_FORCE) && ($urandom_range(9) == 0)) begin
            forced_due[l] = now + longint'($urandom_range(long_wait_max));
          end else begin
            forced_due[l] = now + longint'($urandom_range(forced_wait_max));
          end
        end
        go = (serve != SERVE_NONE) && (now >= forced_due[l]);
      end else begin
        forced_seen[l] = -1;
        go = (serve == SERVE_ALL) && (int'($urandom_range(99)) < polite_percent);
      end
      if (!go) continue;
      forced_seen[l]               = -1;
      next_cmd.row[port].valid      = 1'b1;
      next_cmd.row[port].op         = (cfg.power.all_bank
                                       || (int'($urandom_range(99)) < refab_percent))
                                      ? LMC_ROW_REFAB : LMC_ROW_REFPB;
      next_cmd.row[port].layer      = LMC_LAYER_W'(l);
      next_cmd.row[port].all_layers = cfg.boot.merged;
      next_cmd.row[port].bank       = ref_sched_req[l].bank;
      port_busy[port]               = 1'b1;
    end
  endfunction

  // Remember which requests were forced, so that the scheduler model sees a refresh become forced
  function automatic void note_forced();
    for (int l = 0; l < LAYERS_MAX; l++) begin
      forced_prev[l] = ref_sched_req[l].valid && ref_sched_req[l].forced;
    end
  endfunction

  // Cycle process: check, accept, model, plan
  always @(negedge clk) begin
    if (running) begin
      check_outputs();
      schedule();
      note_forced();
      model_step();
      yield_sr_hold_q = cfg.power.sr_request && init_all_done;
      now++;
    end else begin
      sched_pwr_ready = 1'b0;
      next_cmd        = '0;
    end
  end

  // Reset into one configuration
  task automatic start_phase(string name, logic [1:0] layers_log2, logic merged, logic all_bank);
    lmc_timing_t timing;
    running = 1'b0;
    @(negedge clk);
    if ((1 << layers_log2) > LAYERS_MAX) begin
      layers_log2 = 2'($clog2(LAYERS_MAX));
    end
    rst_n                     = 1'b0;
    cfg                       = '0;
    cfg.boot.layers_log2      = layers_log2;
    cfg.boot.merged           = merged;
    timing                    = '0;
    timing.t_refi             = 16'd1300;
    cfg.timing[0]             = timing;
    timing.t_refi             = 16'd1040;
    timing.half_rate          = 1'b1;
    cfg.timing[1]             = timing;
    cfg.power.refresh_enable  = 1'b1;
    cfg.power.all_bank        = all_bank;
    stim_done                 = 1'b0;
    stim_idle                 = 1'b0;
    stim_host_idle            = 1'b1;
    stim_map_idle             = 1'b1;
    stim_wake                 = 1'b0;
    stim_block                = 1'b0;
    stim_seq_quiesce          = 1'b0;
    stim_init_quiesce         = 1'b0;
    stim_training             = 1'b0;
    stim_rate                 = 2'd0;
    serve                     = SERVE_ALL;
    forced_wait_max           = 4;
    long_wait_max             = 4;
    serve_wait_max            = -1;
    polite_percent            = 30;
    accept_percent            = 60;
    refab_percent             = 0;
    inject_refab              = 1'b0;
    model_elapsed             = 0;
    model_rate                = 0;
    model_interval            = 0;
    model_idle_count          = 0;
    model_state               = M_ACTIVE;
    model_ticks               = 0;
    dut_ticks                 = 0;
    last_debt0                = 0;
    last_paid0                = 0;
    residency                 = 0;
    max_debt                  = 0;
    min_debt                  = 0;
    for (int l = 0; l < LAYERS_MAX; l++) begin
      model_debt[l]    = 0;
      model_pointer[l] = 0;
      model_valid[l]   = 1'b0;
      model_ahead[l]   = 1'b0;
      model_forced[l]  = 1'b0;
      model_serve[l]   = 1'b0;
      model_hold[l]    = 1'b0;
      model_bank[l]    = 0;
      forced_seen[l]   = -1;
      forced_due[l]    = 0;
      forced_prev[l]   = 1'b0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    now     = 0;
    running = 1'b1;
    $display("phase %s: %0d layers, merged %0b, all-bank %0b", name, 1 << layers_log2, merged,
             all_bank);
  endtask

  // Finish initialization as the PHY interface does, REFAB first
  task automatic finish_init();
    @(posedge clk);
    inject_refab = 1'b1;
    cycles(3);
    stim_done = 1'b1;
  endtask

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Signals a phase can wait for
  typedef enum int {
    P_PWR_REQUEST,
    P_POWERDOWN,
    P_SELFREFRESH,
    P_FORCED,
    P_DEBT_HIGH,
    P_DEBT_SEVEN
  } probe_e;

  function automatic logic probe(probe_e which);
    unique case (which)
      P_PWR_REQUEST: return pwr_sched_cmd.valid;
      P_POWERDOWN:   return bank_pwr_powerdown;
      P_SELFREFRESH: return bank_pwr_selfrefresh;
      P_DEBT_HIGH:   return signed_debt(0) == DEBT_FORCE - 1;
      P_DEBT_SEVEN:  return signed_debt(0) == 7;
      default:       return ref_sched_req[0].forced;
    endcase
  endfunction

  // Wait for a signal, returning the falling edges counted
  task automatic wait_for(string what, int limit, probe_e which, logic value, output int waited);
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while ((probe(which) !== value) && (waited < limit));
    if (probe(which) !== value) fail($sformatf("timed out waiting for %s", what));
  endtask

  // Temperature rate scales the interval
  task automatic phase_temperature();
    start_phase("temperature", 2'd2, 1'b0, 1'b0);
    finish_init();
    polite_percent = 100;
    cycles(20);
    for (int rate = 0; rate < 4; rate++) begin
      int ticks_before;
      int window;
      int expected;
      int measured;
      stim_rate = 2'(rate);
      cycles(200);
      window       = 40 * interval_now(rate);
      ticks_before = dut_ticks;
      cycles(window);
      measured = dut_ticks - ticks_before;
      expected = window / interval_now(rate);
      $display("  rate %0d: %0d intervals in %0d cycles, expected interval %0d, measured %0d",
               rate, measured, window, interval_now(rate), window / measured);
      if ((measured < expected - 1) || (measured > expected + 1)) begin
        fail($sformatf("rate %0d gave %0d intervals, expected %0d", rate, measured, expected));
      end
    end
  endtask

  // A commit of ALL_BANK inside an interval ends that interval at its old length
  task automatic phase_mode_commit();
    int offset;
    int waited;
    int gap;
    int ticks;
    start_phase("refresh mode commit", 2'd2, 1'b0, 1'b0);
    finish_init();
    serve = SERVE_FORCED;
    for (int step = 0; step < 4; step++) begin
      logic all_bank;
      int   old_length;
      int   new_length;
      all_bank   = cfg.power.all_bank;
      old_length = interval_now(0);
      new_length = int'(cfg.timing[0].t_refi) >> (all_bank ? $clog2(BANKS_PER_LAYER) : 0);

      // Commit at a chosen offset after a tick
      offset = 10 + 20 * step;
      ticks  = dut_ticks;
      waited = 0;
      while ((dut_ticks == ticks) && (waited < 2 * old_length)) begin
        cycles(1);
        waited++;
      end
      cycles(offset);
      cfg.power.all_bank = !all_bank;

      // Time the next two ticks
      ticks = dut_ticks;
      gap   = 0;
      while ((dut_ticks == ticks) && (gap < 2 * old_length)) begin
        cycles(1);
        gap++;
      end
      if (gap != old_length - offset) begin
        fail($sformatf("interval across the commit ended %0d cycles after it, expected %0d", gap,
                       old_length - offset));
      end
      ticks = dut_ticks;
      gap   = 0;
      while ((dut_ticks == ticks) && (gap < 2 * new_length)) begin
        cycles(1);
        gap++;
      end
      if (gap != new_length) fail($sformatf("first interval after the commit %0d cycles, expected %0d", gap, new_length));
      $display("  %s to %s at offset %0d: the running interval kept %0d cycles, the next took %0d",
               all_bank ? "all-bank" : "per-bank", all_bank ? "per-bank" : "all-bank", offset, old_length, gap);
    end
  endtask

  // Idle controller pulls refresh in down to the floor
  task automatic phase_pull_in(logic all_bank);
    start_phase(all_bank ? "pull-in all-bank" : "pull-in per-bank", 2'd3, 1'b0, all_bank);
    finish_init();
    stim_idle      = 1'b1;
    polite_percent = 50;
    cycles(all_bank ? 6000 : 2000);
    for (int l = 0; l < layer_count(); l++) begin
      if (signed_debt(l) > DEBT_FLOOR + 1) begin
        fail($sformatf("layer %0d debt %0d not pulled in", l, signed_debt(l)));
      end
    end
    $display("  lowest debt %0d, debt of layer 0 now %0d", min_debt, signed_debt(0));
    if (min_debt != DEBT_FLOOR) fail("debt never reached the pull-in floor");
  endtask

  // A switch quiesce pulls every layer in to the switch target and no further
  task automatic phase_switch_pull(logic all_bank);
    int lowest;
    start_phase(all_bank ? "switch pull-in all-bank" : "switch pull-in per-bank", 2'd2, 1'b0, all_bank);
    finish_init();
    stim_rate = 2'd2;
    serve     = SERVE_NONE;
    cycles(interval_now(0) + 4 * interval_now(2) + 10);
    serve            = SERVE_FORCED;
    stim_seq_quiesce = 1'b1;
    min_debt         = 0;
    cycles(all_bank ? 2000 : 600);
    lowest = 0;
    for (int l = 0; l < layer_count(); l++) begin
      if (signed_debt(l) > switch_ahead() + 1) begin
        fail($sformatf("layer %0d debt %0d under the switch quiesce, expected at most %0d", l,
                       signed_debt(l), switch_ahead() + 1));
      end
    end
    if (min_debt != switch_ahead()) begin
      fail($sformatf("lowest debt %0d under the switch quiesce, expected %0d", min_debt, switch_ahead()));
    end
    $display("  debt before the quiesce up to %0d, lowest under it %0d, layer 0 now %0d", max_debt, min_debt,
             signed_debt(0));
    stim_seq_quiesce = 1'b0;
    serve            = SERVE_ALL;
    cycles(200);
  endtask

  // Only forced refreshes are served, some of them late
  task automatic phase_starve(int rate, logic merged);
    int interval;
    start_phase($sformatf("starvation rate %0d", rate), 2'd2, merged, 1'b0);
    finish_init();
    stim_rate = 2'(rate);
    serve     = SERVE_FORCED;
    cycles(5);
    interval        = interval_now(rate);
    forced_wait_max = interval / 4;
    long_wait_max   = 3 * interval;
    cycles(200 * interval);
    $display("  highest debt %0d with forced waits up to %0d cycles", max_debt, long_wait_max);
    if (max_debt > DEBT_LIMIT) fail("debt passed its limit");
    if (max_debt < DEBT_FORCE) fail("starvation never forced a refresh");
  endtask

  // A forced refresh goes before self-refresh entry, and the debt is held inside it
  task automatic phase_selfrefresh();
    int held[LAYERS_MAX];
    int waited;
    bit asked;
    start_phase("self-refresh hold", 2'd2, 1'b0, 1'b0);
    finish_init();
    stim_rate          = 2'd2;
    serve              = SERVE_NONE;
    cfg.power.sr_enable = 1'b1;
    cfg.power.sr_idle   = 16'd20;
    wait_for("forced refresh", 20 * interval_now(2), P_FORCED, 1'b1, waited);

    // Check that no SRE is asked for while the refresh stays forced
    stim_idle = 1'b1;
    asked     = 1'b0;
    for (int step = 0; step < 2 * interval_now(2); step++) begin
      cycles(1);
      if (pwr_sched_cmd.valid && (pwr_sched_cmd.op == LMC_ROW_SRE)) asked = 1'b1;
    end
    if (asked) fail("SRE asked for with a refresh forced");
    serve = SERVE_FORCED;
    wait_for("self-refresh after the forced refresh", 40 * interval_now(2), P_SELFREFRESH, 1'b1, waited);
    serve = SERVE_NONE;
    for (int l = 0; l < layer_count(); l++) begin
      held[l] = signed_debt(l);
      if (held[l] >= DEBT_FORCE) fail($sformatf("layer %0d entered self-refresh with debt %0d", l, held[l]));
    end
    $display("  entered self-refresh with debt %0d once the forced refresh was served", held[0]);
    cycles(30 * interval_now(2));
    for (int l = 0; l < layer_count(); l++) begin
      if (signed_debt(l) != held[l]) fail($sformatf("layer %0d debt moved in self-refresh", l));
    end
    stim_wake = 1'b1;
    stim_idle = 1'b0;
    wait_for("self-refresh exit", 50, P_SELFREFRESH, 1'b0, waited);
    for (int l = 0; l < layer_count(); l++) begin
      if ((signed_debt(l) != held[l]) && (signed_debt(l) != held[l] + 1)) begin
        fail($sformatf("layer %0d debt %0d after exit, held %0d", l, signed_debt(l), held[l]));
      end
    end
    $display("  first cycle after exit: debt %0d", signed_debt(0));
    serve = SERVE_FORCED;
    stim_wake = 1'b0;
    cycles(200);
  endtask

  // An idle or software SRE waits until every layer is pulled in to the switch target
  task automatic phase_sr_pull_in(logic all_bank, logic software);
    int  waited;
    int  fills;
    int  highest;
    bit  early;
    string mode;
    string entry;
    mode  = all_bank ? "all-bank" : "per-bank";
    entry = software ? "software" : "idle";
    start_phase($sformatf("self-refresh pull-in %s, %s", mode, entry), 2'd2, 1'b0, all_bank);
    finish_init();
    stim_rate = 2'd2;
    serve     = SERVE_NONE;

    // Let the debt climb to one short of forced
    wait_for("debt below forced", 40 * interval_now(2), P_DEBT_HIGH, 1'b1, waited);
    serve = SERVE_FORCED;
    if (software) begin
      cfg.power.sr_request = 1'b1;
    end else begin
      cfg.power.sr_enable = 1'b1;
      cfg.power.sr_idle   = 16'd8;
      stim_idle           = 1'b1;
    end

    // Count forced refreshes until SRE is asked for, and check every layer at that cycle
    fills   = 0;
    early   = 1'b0;
    waited  = 0;
    while (!(pwr_sched_cmd.valid && (pwr_sched_cmd.op == LMC_ROW_SRE)) && (waited < 60 * interval_now(2))) begin
      cycles(1);
      waited++;
      for (int p = 0; p < 2; p++) begin
        if (sched_all_cmd.row[p].valid && (sched_all_cmd.row[p].op inside {LMC_ROW_REFPB, LMC_ROW_REFAB})) fills++;
      end
    end
    if (!(pwr_sched_cmd.valid && (pwr_sched_cmd.op == LMC_ROW_SRE))) fail("SRE never asked for");
    highest = DEBT_FLOOR;
    for (int l = 0; l < layer_count(); l++) begin
      if (signed_debt(l) > highest) highest = signed_debt(l);
      if (signed_debt(l) > switch_ahead()) early = 1'b1;
    end
    if (early) fail($sformatf("SRE asked for with a layer at debt %0d, above %0d", highest, switch_ahead()));
    $display("  SRE asked for after %0d cycles and %0d refreshes, highest debt %0d", waited, fills, highest);
    wait_for("self-refresh", 200, P_SELFREFRESH, 1'b1, waited);
    cfg.power.sr_request = 1'b0;
    cfg.power.sr_enable  = 1'b0;
    stim_idle            = 1'b0;
    wait_for("self-refresh exit", 50, P_SELFREFRESH, 1'b0, waited);
    cycles(100);
  endtask

  // REFRESH.ENABLE cleared at a debt of 7: the timers stop, the forced refreshes still issue until
  // every debt is 4, and nothing else is requested. Set again, the debt stays within its limit
  // while forced refreshes take the serve window and the close of the scheduler.
  task automatic phase_refresh_off_forced();
    int waited;
    bit dropped;
    bit extra;
    start_phase("refresh off at a forced debt", 2'd2, 1'b0, 1'b0);
    finish_init();
    stim_rate = 2'd2;
    serve     = SERVE_NONE;
    wait_for("debt of 7", 20 * interval_now(2), P_DEBT_SEVEN, 1'b1, waited);
    cfg.power.refresh_enable = 1'b0;
    serve                    = SERVE_FORCED;
    forced_wait_max          = 6;
    dropped                  = 1'b0;
    extra                    = 1'b0;
    for (int step = 0; step < 20 * interval_now(2); step++) begin
      cycles(1);
      for (int l = 0; l < layer_count(); l++) begin
        if ((signed_debt(l) >= DEBT_FORCE) && !ref_sched_req[l].forced) dropped = 1'b1;
        if ((signed_debt(l) < DEBT_FORCE) && ref_sched_req[l].valid) extra = 1'b1;
      end
    end
    if (dropped) fail("a forced refresh was dropped while REFRESH.ENABLE was clear");
    if (extra) fail("a refresh below the forced debt was requested while REFRESH.ENABLE was clear");
    for (int l = 0; l < layer_count(); l++) begin
      if (signed_debt(l) != DEBT_FORCE - 1) begin
        fail($sformatf("layer %0d at debt %0d with REFRESH.ENABLE clear, expected %0d", l, signed_debt(l),
                       DEBT_FORCE - 1));
      end
    end
    $display("  REFRESH.ENABLE cleared at debt 7: forced refreshes paid every layer down to %0d", signed_debt(0));

    // Serve a refresh that may serve its snapshot as late as a serve window of tRFCpb and a close
    // allow, and any other forced one within half an interval
    cfg.power.refresh_enable = 1'b1;
    serve_wait_max           = 44 + 30;
    forced_wait_max          = interval_now(2) / 2;
    max_debt                 = 0;
    cycles(40 * interval_now(2));
    $display("  REFRESH.ENABLE set again: highest debt %0d over %0d intervals", max_debt, 40);
    if (max_debt > DEBT_LIMIT) fail("debt passed its limit after REFRESH.ENABLE was set again");
  endtask

  // A refresh forced again after training, above the forced debt, serves nothing first and holds
  // the bank after the pointer. One forced by the tick to 5 may serve.
  task automatic phase_training_high();
    int waited;
    bit rise_checked;
    start_phase("training at a high debt", 2'd2, 1'b0, 1'b0);
    finish_init();
    stim_rate = 2'd2;
    serve     = SERVE_NONE;
    wait_for("forced refresh", 20 * interval_now(2), P_FORCED, 1'b1, waited);
    if (!ref_sched_req[0].serve || ref_sched_req[0].hold_next) begin
      fail($sformatf("refresh forced by the tick to 5 with serve %0b and hold %0b, expected 1 and 0",
                     ref_sched_req[0].serve, ref_sched_req[0].hold_next));
    end
    stim_init_quiesce = 1'b1;
    stim_training     = 1'b1;
    cycles(2 * interval_now(2));
    stim_training     = 1'b0;
    rise_checked      = 1'b0;
    for (int step = 0; step < 10 && !rise_checked; step++) begin
      cycles(1);
      if (ref_sched_req[0].forced) begin
        rise_checked = 1'b1;
        if (signed_debt(0) < DEBT_HOLD) fail($sformatf("debt %0d after training, expected 6 or more", signed_debt(0)));
        if (ref_sched_req[0].serve || !ref_sched_req[0].hold_next) begin
          fail($sformatf("refresh forced again at debt %0d with serve %0b and hold %0b, expected 0 and 1",
                         signed_debt(0), ref_sched_req[0].serve, ref_sched_req[0].hold_next));
        end
      end
    end
    if (!rise_checked) fail("no forced refresh after training");
    $display("  forced again after training at debt %0d: serve %0b, hold %0b", signed_debt(0), ref_sched_req[0].serve,
             ref_sched_req[0].hold_next);
    stim_init_quiesce = 1'b0;
    serve             = SERVE_FORCED;
    cycles(20 * interval_now(2));
  endtask

  // Software holds self-refresh through traffic
  task automatic phase_software_sr();
    int waited;
    start_phase("software self-refresh", 2'd2, 1'b0, 1'b0);
    finish_init();
    cycles(20);
    cfg.power.sr_request = 1'b1;
    wait_for("SRE request", 60, P_PWR_REQUEST, 1'b1, waited);
    if ((pwr_sched_cmd.op != LMC_ROW_SRE) || !pwr_sched_quiesce) begin
      fail("software request did not ask for SRE with quiesce");
    end
    $display("  SRE asked for %0d cycles after the request, once every layer was pulled in", waited);
    wait_for("self-refresh", 50, P_SELFREFRESH, 1'b1, waited);
    stim_wake = 1'b1;
    cycles(200);
    if (!bank_pwr_selfrefresh) fail("traffic ended a software self-refresh");
    stim_wake = 1'b0;
    cfg.power.sr_request = 1'b0;
    wait_for("self-refresh exit", 20, P_SELFREFRESH, 1'b0, waited);
    $display("  held through 200 cycles of wake, left %0d cycles after the request cleared",
             waited);

    // Idle entry asks for SRX in the cycle after the wake, from a register
    cfg.power.sr_enable = 1'b1;
    cfg.power.sr_idle   = 16'd50;
    stim_idle           = 1'b1;
    wait_for("idle self-refresh", 100, P_SELFREFRESH, 1'b1, waited);
    cycles(10);
    stim_wake = 1'b1;
    wait_for("SRX request", 5, P_PWR_REQUEST, 1'b1, waited);
    if ((waited != 2) || (pwr_sched_cmd.op != LMC_ROW_SRX)) begin
      fail($sformatf("SRX request %0d edges after wake, expected 2", waited));
    end
    stim_wake = 1'b0;
    stim_idle = 1'b0;
    cycles(100);
  endtask

  // Power-down entry after the idle time and exit causes
  task automatic phase_powerdown();
    int waited;
    start_phase("power-down timing", 2'd2, 1'b0, 1'b0);
    finish_init();
    cfg.power.refresh_enable = 1'b0;
    cfg.power.pd_enable      = 1'b1;
    cfg.power.pd_idle        = 10'd37;
    accept_percent           = 100;
    cycles(10);

    // The request follows the 37th idle cycle, counted from the edge that sets idle
    for (int exit_cause = 0; exit_cause < 5; exit_cause++) begin
      stim_idle = 1'b1;
      wait_for("PDE request", 100, P_PWR_REQUEST, 1'b1, waited);
      if ((waited != 38) || (pwr_sched_cmd.op != LMC_ROW_PDE)) begin
        fail($sformatf("PDE request %0d edges after idle, expected 38", waited));
      end
      wait_for("power-down", 10, P_POWERDOWN, 1'b1, waited);
      cycles(20);

      // Leave for wake, new traffic, block, quiesce from the sequencer or init
      unique case (exit_cause)
        0: stim_wake = 1'b1;
        1: stim_idle = 1'b0;
        2: stim_block = 1'b1;
        3: stim_seq_quiesce = 1'b1;
        default: stim_init_quiesce = 1'b1;
      endcase
      if (exit_cause == 0) begin
        wait_for("power-down exit", 10, P_POWERDOWN, 1'b0, waited);
        if (waited != 3) begin
          fail($sformatf("wake: power-down left %0d edges after the wake, expected 3", waited));
        end
      end else begin
        wait_for("PDX request", 10, P_PWR_REQUEST, 1'b1, waited);
        if ((waited != 2) || (pwr_sched_cmd.op != LMC_ROW_PDX)) begin
          fail($sformatf("exit cause %0d: PDX request %0d edges after the cause", exit_cause,
                         waited));
        end
      end
      wait_for("power-down exit", 10, P_POWERDOWN, 1'b0, waited);
      stim_wake         = 1'b0;
      stim_idle         = 1'b0;
      stim_block        = 1'b0;
      stim_seq_quiesce  = 1'b0;
      stim_init_quiesce = 1'b0;
      cycles(10);
    end
    $display("  PDE one cycle after 37 idle cycles, PDX issued in the wake cycle, requested a cycle after 4 other causes");

    // A forced refresh ends power-down in the cycle it is raised
    cfg.power.refresh_enable = 1'b1;
    stim_rate      = 2'd2;
    stim_idle      = 1'b1;
    polite_percent = 100;
    wait_for("power-down with refresh", 200, P_POWERDOWN, 1'b1, waited);
    wait_for("forced refresh in power-down", 20 * interval_now(2), P_FORCED, 1'b1, waited);
    if (!(pwr_sched_cmd.valid && (pwr_sched_cmd.op == LMC_ROW_PDX))) begin
      fail("forced refresh did not request PDX in the same cycle");
    end
    $display("  forced refresh after %0d cycles in power-down requests PDX at once", waited);
    polite_percent = 20;
    cycles(400);
  endtask

  // A request in the host port or the address-map register keeps the stack out of
  // power-down and self-refresh while the scheduler sees empty queues
  task automatic phase_pipeline();
    int request_edges;
    int waited;
    start_phase("request pipeline", 2'd2, 1'b0, 1'b0);
    finish_init();
    cfg.power.refresh_enable = 1'b0;
    cfg.power.pd_idle        = 10'd37;
    cfg.power.sr_idle        = 16'd60;
    accept_percent           = 100;
    stim_idle                = 1'b1;
    cycles(10);

    // Hold one of the two flags low for far longer than either idle time
    for (int source = 0; source < 2; source++) begin
      stim_host_idle      = (source != 0);
      stim_map_idle       = (source == 0);
      cfg.power.pd_enable = 1'b1;
      cfg.power.sr_enable = 1'b1;
      request_edges       = 0;
      for (int cycle = 0; cycle < 300; cycle++) begin
        @(negedge clk);
        if (pwr_sched_cmd.valid && pwr_sched_cmd.op inside {LMC_ROW_PDE, LMC_ROW_SRE}) begin
          request_edges++;
        end
      end
      if (request_edges != 0 || bank_pwr_powerdown || bank_pwr_selfrefresh) begin
        fail($sformatf("%s busy: power-state entry presented in %0d cycles",
                       (source == 0) ? "host port" : "address map", request_edges));
      end
      cfg.power.pd_enable = 1'b0;
      cfg.power.sr_enable = 1'b0;
      stim_host_idle      = 1'b1;
      stim_map_idle       = 1'b1;
      cycles(10);
    end

    // A one-cycle request in either place restarts the idle count
    for (int source = 0; source < 2; source++) begin
      stim_idle           = 1'b0;
      cycles(2);
      stim_idle           = 1'b1;
      cfg.power.pd_enable = 1'b1;
      cycles(30);
      if (source == 0) stim_host_idle = 1'b0;
      else stim_map_idle = 1'b0;
      cycles(1);
      stim_host_idle = 1'b1;
      stim_map_idle  = 1'b1;
      wait_for("PDE request", 100, P_PWR_REQUEST, 1'b1, waited);
      if ((waited != 38) || (pwr_sched_cmd.op != LMC_ROW_PDE)) begin
        fail($sformatf("%s blip: PDE request %0d edges after it ended, expected 38",
                       (source == 0) ? "host port" : "address map", waited));
      end
      wait_for("power-down", 10, P_POWERDOWN, 1'b1, waited);
      cfg.power.pd_enable = 1'b0;
      wait_for("power-down exit", 20, P_POWERDOWN, 1'b0, waited);
      cycles(10);
    end
    stim_idle = 1'b0;
    $display("  no power-down or self-refresh entry with the host port or the address map busy");
    $display("  a one-cycle request in either restarts the idle count of %0d cycles", cfg.power.pd_idle);
  endtask

  // Random mix of everything with the model checking each cycle
  task automatic phase_random(logic [1:0] layers_log2, logic merged, logic all_bank);
    start_phase("random", layers_log2, merged, all_bank);
    cfg.power.pd_enable = 1'b1;
    cfg.power.pd_idle   = 10'($urandom_range(60));
    cfg.power.sr_enable = 1'($urandom_range(1));
    cfg.power.sr_request = 1'b0;
    cfg.power.sr_idle   = 16'($urandom_range(400, 100));
    forced_wait_max     = 6;
    long_wait_max       = 40;
    refab_percent       = 5;
    cycles(10);
    finish_init();
    for (int step = 0; step < 400; step++) begin
      int pick;
      pick = int'($urandom_range(99));
      if (pick < 40) begin
        stim_idle = 1'($urandom_range(1));
      end else if (pick < 50) begin
        stim_wake = ($urandom_range(3) == 0);
      end else if (pick < 55) begin
        stim_host_idle = ($urandom_range(2) != 0);
        stim_map_idle  = ($urandom_range(2) != 0);
      end else if (pick < 62) begin
        stim_rate = 2'($urandom_range(3));
      end else if (pick < 67) begin
        stim_block = ($urandom_range(3) == 0);
      end else if (pick < 70) begin
        stim_seq_quiesce = ($urandom_range(4) == 0);
      end else if (pick < 73) begin
        stim_init_quiesce = ($urandom_range(4) == 0);

        // Hold refresh for a short training, well inside the debt limit
        if (stim_init_quiesce && ($urandom_range(1) == 0)) begin
          stim_training = 1'b1;
          cycles(int'($urandom_range(12, 1)));
          stim_training = 1'b0;
        end
      end else if (pick < 85) begin
        polite_percent = int'($urandom_range(100));
      end else if (pick < 88) begin
        cfg.power.sr_request = ($urandom_range(2) == 0);
      end else if (pick < 90) begin
        cfg.power.refresh_enable = ($urandom_range(3) != 0);
      end
      cycles(int'($urandom_range(80, 1)));
    end
    $display("  debt range %0d to %0d", min_debt, max_debt);
    if (max_debt > DEBT_LIMIT) fail("debt passed its limit");
  endtask

  // Cycle watchdog
  initial begin
    #(64'd200_000_000);
    $display("TEST FAILED: watchdog expired");
    $fatal(1, "watchdog");
  end

  initial begin
    int unsigned max_log2;
    int unsigned seed;
    // Take the seed from the command line when given
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    running = 1'b0;
    rst_n   = 1'b0;
    errors  = 0;
    checks  = 0;
    max_log2 = $clog2(LAYERS_MAX);
    stim_done = 1'b0;
    stim_idle = 1'b0;
    stim_host_idle = 1'b1;
    stim_map_idle = 1'b1;
    stim_wake = 1'b0;
    stim_block = 1'b0;
    stim_seq_quiesce = 1'b0;
    stim_init_quiesce = 1'b0;
    stim_rate = 2'd0;
    $display("tb_refresh_power: %0d layers max, %0d banks per layer, seed %0d", LAYERS_MAX,
             BANKS_PER_LAYER, seed);

    phase_temperature();
    phase_mode_commit();
    phase_pull_in(1'b0);
    phase_pull_in(1'b1);
    phase_switch_pull(1'b0);
    phase_switch_pull(1'b1);
    phase_starve(0, 1'b0);
    phase_starve(2, 1'b0);
    phase_starve(2, 1'b1);
    phase_selfrefresh();
    phase_sr_pull_in(1'b0, 1'b0);
    phase_sr_pull_in(1'b0, 1'b1);
    phase_sr_pull_in(1'b1, 1'b0);
    phase_software_sr();
    phase_refresh_off_forced();
    phase_training_high();
    phase_powerdown();
    phase_pipeline();
    for (int r = 0; r < 4; r++) begin
      for (int unsigned log2 = 1; log2 <= max_log2; log2++) begin
        phase_random(2'(log2), 1'($urandom_range(1)), 1'($urandom_range(1)));
      end
    end
    running = 1'b0;

    $display("checks %0d, errors %0d", checks, errors);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "refresh and power mismatches");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

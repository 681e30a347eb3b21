// Scheduler unit testbench

module tb_scheduler #(
    parameter int RD_ENTRIES = 64,
    parameter int WR_ENTRIES = 64
);
  import lmc_pkg::*;
  import tb_sched_bank_pkg::*;
  import tb_sched_queue_pkg::*;
  import tb_sched_ref_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400000;

  typedef enum int {
    PHASE_RANDOM,
    PHASE_R9,
    PHASE_IDLE,
    PHASE_QUIESCE,
    PHASE_LIMIT,
    PHASE_OWED
  } phase_kind_e;

  // Settings of one phase
  typedef struct {
    string       name;
    phase_kind_e kind;
    int          layers_log2;
    bit          merged;
    bit          half_rate;
    bit          in_order;
    bit          all_bank;
    int          page_idle;
    int          age_cap;
    int          switch_after;
    int          wr_high;
    int          wr_low;
    int          refresh_permille;
    int          forced_after;
    int          serve_pct;
    int          hold_pct;
    int          min_hold;
    int          throttle_pct;
    int          cycles;
    int          rd_pct;
    int          wr_pct;
    int          wr_max;
    int          fill_pct;
    int          wait_pct;
    int          qos_pct;
    int          banks_used;
    int          rows_used;
    int          layers_used;
    int          t_ccd_s;
    int          t_ccd_l;
    int          hit_limit;
    int          probe_wait;
    int          starve_limit;
    int          min_back_to_back;
    int          min_stale;
    int          min_r19;
    int          order_period;
    int          min_fresh;
  } phase_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Design under test
  lmc_cfg_t                                            cfg;
  lmc_sched_ent_t [    RD_ENTRIES-1:0]                 rd_ent;
  lmc_sched_ent_t [    WR_ENTRIES-1:0]                 wr_ent;
  logic           [    RD_ENTRIES-1:0][RD_ENTRIES-1:0] rd_older;
  logic           [    WR_ENTRIES-1:0][WR_ENTRIES-1:0] wr_older;
  logic           [    RD_ENTRIES-1:0][RD_ENTRIES-1:0] rd_same;
  logic           [    WR_ENTRIES-1:0][WR_ENTRIES-1:0] wr_same;
  logic           [    RD_ENTRIES-1:0][WR_ENTRIES-1:0] rw_same;
  logic           [               6:0]                 wr_count;
  logic           [    RD_ENTRIES-1:0]                 rd_due;
  logic           [    WR_ENTRIES-1:0]                 wr_due;
  lmc_pick_t                                           pick;
  logic           [ LMC_BANKS_MAX-1:0]                 act_ok;
  logic           [ LMC_BANKS_MAX-1:0]                 pre_ok;
  logic           [ LMC_BANKS_MAX-1:0]                 rd_ok;
  logic           [ LMC_BANKS_MAX-1:0]                 wr_ok;
  logic           [ LMC_BANKS_MAX-1:0]                 refpb_ok;
  logic           [LMC_LAYERS_MAX-1:0]                 refab_ok;
  logic           [              15:0]                 chan_ok;
  logic           [ LMC_BANKS_MAX-1:0]                 open_table;
  logic                                                all_closed;
  logic           [LMC_LAYERS_MAX-1:0]                 slot_rd_ok;
  logic           [LMC_LAYERS_MAX-1:0]                 slot_wr_ok;
  lmc_ref_req_t   [LMC_LAYERS_MAX-1:0]                 ref_req;
  lmc_row_cmd_t                                        pwr_cmd;
  lmc_row_cmd_t                                        seq_cmd;
  lmc_row_cmd_t                                        init_cmd;
  logic                                                pwr_ready;
  logic                                                pwr_powerdown;
  logic                                                host_wake;
  logic                                                seq_ready;
  logic                                                init_ready;
  logic                                                seq_quiesce;
  logic                                                init_quiesce;
  logic                                                pwr_quiesce;
  logic                                                quiesced;
  logic                                                pwr_idle;
  lmc_cmd_issue_t                                      issue;
  logic           [               6:0]                 rd_count;
  localparam int RD_IDX_W = $clog2(RD_ENTRIES);
  logic           [      RD_IDX_W-1:0]                 rd_free;
  lmc_req_t                                            map_req;
  logic                                                map_valid;
  logic                                                map_rd_ready;
  logic           [    WR_ENTRIES-1:0]                 wr_closed;
  logic           [ LMC_BANKS_MAX-1:0][ LMC_ROW_W-1:0] open_row_table;

  // Readiness driven in the previous cycle, which the scheduler holds as its registered copy
  logic           [ LMC_BANKS_MAX-1:0]                 act_ok_prev;
  logic           [ LMC_BANKS_MAX-1:0]                 pre_ok_prev;
  logic           [ LMC_BANKS_MAX-1:0]                 rd_ok_prev;
  logic           [ LMC_BANKS_MAX-1:0]                 wr_ok_prev;
  logic           [ LMC_BANKS_MAX-1:0]                 refpb_ok_prev;
  logic           [LMC_LAYERS_MAX-1:0]                 refab_ok_prev;
  logic           [              15:0]                 chan_ok_prev;
  logic           [LMC_LAYERS_MAX-1:0]                 slot_rd_ok_prev;
  logic           [LMC_LAYERS_MAX-1:0]                 slot_wr_ok_prev;
  bit                                                  view_any_prev;

  lmc_scheduler #(
      .RD_ENTRIES(RD_ENTRIES),
      .WR_ENTRIES(WR_ENTRIES)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .queue_sched_rd_ent  (rd_ent),
      .queue_sched_wr_ent  (wr_ent),
      .queue_sched_rd_older(rd_older),
      .queue_sched_wr_older(wr_older),
      .queue_sched_rd_same (rd_same),
      .queue_sched_wr_same (wr_same),
      .queue_sched_rw_same (rw_same),
      .queue_sched_wr_count(wr_count),
      .queue_sched_rd_count(rd_count),
      .queue_sched_rd_free (rd_free),
      .map_queue_req       (map_req),
      .map_queue_valid     (map_valid),
      .queue_map_rd_ready  (map_rd_ready),
      .sched_queue_wr_closed(wr_closed),
      .queue_sched_rd_due  (rd_due),
      .queue_sched_wr_due  (wr_due),
      .sched_queue_pick    (pick),
      .bank_sched_act_ok   (act_ok),
      .bank_sched_pre_ok   (pre_ok),
      .bank_sched_rd_ok    (rd_ok),
      .bank_sched_wr_ok    (wr_ok),
      .bank_sched_refpb_ok (refpb_ok),
      .bank_sched_refab_ok (refab_ok),
      .bank_sched_chan_ok  (chan_ok),
      .bank_all_open       (open_table),
      .bank_all_open_row   (open_row_table),
      .bank_all_closed     (all_closed),
      .slot_sched_rd_ok    (slot_rd_ok),
      .slot_sched_wr_ok    (slot_wr_ok),
      .ref_sched_req       (ref_req),
      .pwr_sched_cmd       (pwr_cmd),
      .pwr_sched_yield     (1'b0),
      .sched_pwr_ready     (pwr_ready),
      .bank_sched_powerdown(pwr_powerdown),
      .host_sched_wake     (host_wake),
      .seq_sched_cmd       (seq_cmd),
      .sched_seq_ready     (seq_ready),
      .init_sched_cmd      (init_cmd),
      .sched_init_ready    (init_ready),
      .seq_sched_quiesce   (seq_quiesce),
      .init_sched_quiesce  (init_quiesce),
      .pwr_sched_quiesce   (pwr_quiesce),
      .sched_all_quiesced  (quiesced),
      .sched_pwr_idle      (pwr_idle),
      .sched_all_cmd       (issue)
  );

  // Models
  bank_model      bank;
  slot_model      slots;
  queue_model     queue;
  ref_sched       ref_model;
  phase_t         ph;

  longint         now;
  longint         total_cycles;
  bit             expect_valid;
  lmc_cmd_issue_t expected;
  int             expected_kind[2];
  lmc_pick_t      last_pick;
  bit             traffic_on;
  bit             running;
  bit             use_reference;
  longint         stat_cols;
  longint         stat_rows;
  longint         stat_refresh;
  longint         stat_back_to_back;
  longint         stat_order_flips;
  longint         stat_order_picks;
  bit             order_flip_now;
  int             order_since;
  bit             prev_col;
  int             checks_passed;

  // Refresh requests as the refresh unit would keep them
  bit             rq_valid          [8];
  bit             rq_forced         [8];
  bit             rq_serve          [8];
  bit             rq_hold           [8];
  int             rq_bank           [8];
  longint         rq_start          [8];
  lmc_ref_req_t   [LMC_LAYERS_MAX-1:0] ref_req_prev;
  longint         stat_hold_cycles;
  longint         stat_hold_waits;

  // Directed idle-path probe
  int             probe_state;
  int             probe_bank;
  int unsigned    probe_row;
  int             probe_entry;
  longint         probe_cycle;
  int             probe_done;
  int             probe_delay;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s (phase %s, cycle %0d)", reason, ph.name, now);
    $fatal(1, "TEST FAILED: %s", reason);
  endfunction

  function automatic string row_text(lmc_row_cmd_t r);
    return $sformatf("v%0d op%0d all%0d L%0d B%0d R%0d", r.valid, r.op, r.all_layers, r.layer,
                     r.bank, r.row);
  endfunction

  function automatic string col_text(lmc_cmd_issue_t c);
    return $sformatf(
        "v%0d w%0d ap%0d L%0d G%0d B%0d C%0d src%0d e%0d",
        c.col.valid,
        c.col.write,
        c.col.auto_pre,
        c.col.layer,
        c.col.layer_group,
        c.col.bank,
        c.col.col,
        c.col_src,
        c.col_entry
    );
  endfunction

  function automatic bit same_row(lmc_row_cmd_t a, lmc_row_cmd_t b);
    if (a.valid != b.valid) return 0;
    if (!a.valid) return 1;
    return a.op == b.op && a.all_layers == b.all_layers && a.layer == b.layer && a.bank == b.bank &&
           a.row == b.row && a.mr_addr == b.mr_addr && a.mr_data == b.mr_data;
  endfunction

  function automatic bit same_col(lmc_cmd_issue_t a, lmc_cmd_issue_t b);
    if (a.col.valid != b.col.valid) return 0;
    if (!a.col.valid) return 1;
    return a.col == b.col && a.col_src == b.col_src && a.col_entry == b.col_entry;
  endfunction

  // Configuration of a phase
  function automatic lmc_cfg_t make_cfg(phase_t p);
    lmc_cfg_t    c;
    lmc_timing_t t;
    c                      = '0;
    c.boot.layers_log2     = p.layers_log2[1:0];
    c.boot.merged          = p.merged;
    c.sched.in_order       = p.in_order;
    c.sched.wr_high_mark   = p.wr_high[6:0];
    c.sched.wr_low_mark    = p.wr_low[6:0];
    c.sched.age_cap        = p.age_cap[11:0];
    c.sched.switch_after   = p.switch_after[3:0];
    c.sched.hit_limit      = p.hit_limit[5:0];
    c.sched.page_idle      = p.page_idle[7:0];
    c.power.refresh_enable = 1'b1;
    c.power.all_bank       = p.all_bank;
    t                      = '0;
    t.t_rcd                = 4;
    t.t_rp                 = 4;
    t.t_ras                = 9;
    t.t_rc                 = 13;
    t.t_rrd_s              = 2;
    t.t_rrd_l              = 3;
    t.t_ccd_s              = p.t_ccd_s[7:0];
    t.t_ccd_l              = p.t_ccd_l[7:0];
    t.t_faw                = 11;
    t.t_rtp                = 3;
    t.t_wr                 = 4;
    t.t_wtr_s              = 1;
    t.t_wtr_l              = 3;
    t.t_refi               = 1300;
    t.t_rfcpb              = 18;
    t.t_rfcab              = 34;
    t.t_xp                 = 3;
    t.t_cke                = 3;
    t.t_xs                 = 24;
    t.t_ckesr              = 6;
    t.t_mrd                = 3;
    t.rl                   = 11;
    t.wl                   = 5;
    t.gap_rw               = 2;
    t.gap_wr               = 2;
    c.timing[0]            = t;
    t.half_rate            = 1'b1;
    t.rl                   = 7;
    t.wl                   = 3;
    c.timing[1]            = t;
    c.timing_sel           = p.half_rate;
    return c;
  endfunction

  function automatic int refresh_margin();
    lmc_timing_t t;
    t = cfg.timing[cfg.timing_sel];
    return (cfg.power.all_bank ? t.t_rfcab : t.t_rfcpb) + t.t_rp;
  endfunction

  // Open-row table as the bank engine registers it, before this cycle's command
  function automatic void compute_state();
    for (int b = 0; b < LMC_BANKS_MAX; b++) begin
      open_table[b]     = bank.open[b];
      open_row_table[b] = LMC_ROW_W'(bank.open_row[b]);
    end
    all_closed = bank.all_closed(now);
  endfunction

  // Readiness two cycles ahead, counting the command issued this cycle
  function automatic void compute_ready();
    string why;
    act_ok_prev     = act_ok;
    pre_ok_prev     = pre_ok;
    rd_ok_prev      = rd_ok;
    wr_ok_prev      = wr_ok;
    refpb_ok_prev   = refpb_ok;
    refab_ok_prev   = refab_ok;
    chan_ok_prev    = chan_ok;
    slot_rd_ok_prev = slot_rd_ok;
    slot_wr_ok_prev = slot_wr_ok;
    act_ok   = '0;
    pre_ok   = '0;
    rd_ok    = '0;
    wr_ok    = '0;
    refpb_ok = '0;
    refab_ok = '0;
    chan_ok  = '0;
    for (int b = 0; b < LMC_BANKS_MAX; b++) begin
      if (bank.bank_exists(b)) begin
        act_ok[b]   = bank.act_legal(b, now + 2, why);
        pre_ok[b]   = bank.pre_legal(b, now + 2, why);
        rd_ok[b]    = bank.col_legal(b, 0, now + 2, why);
        wr_ok[b]    = bank.col_legal(b, 1, now + 2, why);
        refpb_ok[b] = bank.refpb_legal(b, now + 2, why);
      end
    end
    for (int l = 0; l < bank.layers(); l++) begin
      refab_ok[l] = bank.refab_legal(l, 0, now + 2, why);
    end
    for (int op = LMC_ROW_PREA; op <= LMC_ROW_MRW; op++) begin
      lmc_row_cmd_t r;
      if (op == LMC_ROW_REFPB) continue;
      r            = '0;
      r.valid      = 1;
      r.op         = lmc_row_op_e'(op);
      r.all_layers = 1;
      chan_ok[op]  = bank.row_legal(r, now + 2, why);
    end
    slot_rd_ok = '0;
    slot_wr_ok = '0;
    for (int l = 0; l < (ph.merged ? (ph.layers_log2 == 3 ? 2 : 1) : bank.layers()); l++) begin
      slot_rd_ok[l] = slots.legal(l, 0, now + 2, why);
      slot_wr_ok[l] = slots.legal(l, 1, now + 2, why);
    end

    // Hide some legal commands at random
    if (ph.throttle_pct > 0) begin
      for (int b = 0; b < LMC_BANKS_MAX; b++) begin
        if ($urandom_range(99) < ph.throttle_pct) act_ok[b] = 1'b0;
        if ($urandom_range(99) < ph.throttle_pct) pre_ok[b] = 1'b0;
        if ($urandom_range(99) < ph.throttle_pct) rd_ok[b] = 1'b0;
        if ($urandom_range(99) < ph.throttle_pct) wr_ok[b] = 1'b0;
      end
      for (int l = 0; l < 8; l++) begin
        if ($urandom_range(99) < ph.throttle_pct) slot_rd_ok[l] = 1'b0;
        if ($urandom_range(99) < ph.throttle_pct) slot_wr_ok[l] = 1'b0;
      end
    end
  endfunction

  // Check the commands issued this cycle and apply them to the models
  function automatic void check_issue(lmc_cmd_issue_t c);
    string why;
    for (int p = 0; p < 2; p++) begin
      if (c.row[p].valid) begin
        if (!bank.row_legal(c.row[p], now, why)) begin
          fail($sformatf("illegal row command on port %0d (%s): %s", p, row_text(c.row[p]), why));
        end
        bank.apply_row(c.row[p], now);
        stat_rows++;
        if (c.row[p].op inside {LMC_ROW_REFPB, LMC_ROW_REFAB}) begin
          stat_refresh++;
        end
      end
    end
    if (c.col.valid) begin
      int b;
      int target;
      b      = bank.index(c.col.layer, c.col.bank);
      target = ph.merged ? c.col.layer_group : c.col.layer;
      if (!bank.col_legal(b, c.col.write, now, why)) begin
        fail($sformatf("illegal column command (%s): %s", col_text(c), why));
      end
      if (!slots.legal(target, c.col.write, now, why)) begin
        fail($sformatf("column command breaks the slot order (%s): %s", col_text(c), why));
      end
      bank.apply_col(c.col, now);
      slots.apply(target, c.col.write, now);
      stat_cols++;
      if (prev_col) begin
        stat_back_to_back++;
      end
    end
    prev_col = c.col.valid;
    slots.prune(now);
  endfunction

  // Refresh requests follow the commands issued, one cycle late
  function automatic void update_refresh(lmc_cmd_issue_t c);
    int layers;
    layers = ph.merged ? 1 : (1 << ph.layers_log2);
    for (int l = 0; l < 8; l++) begin
      ref_req[l]           = '0;
      ref_req[l].valid     = rq_valid[l];
      ref_req[l].forced    = rq_forced[l];
      ref_req[l].serve     = rq_forced[l] && rq_serve[l];
      ref_req[l].hold_next = rq_forced[l] && rq_hold[l];
      ref_req[l].bank      = rq_bank[l][3:0];
    end
    for (int l = 0; l < layers; l++) begin
      if (rq_valid[l]) begin
        for (int p = 0; p < 2; p++) begin
          if (c.row[p].valid && (c.row[p].all_layers || c.row[p].layer == l)) begin
            if ((c.row[p].op == LMC_ROW_REFAB) ||
                (c.row[p].op == LMC_ROW_REFPB && c.row[p].bank == rq_bank[l])) begin
              rq_valid[l]  = 0;
              rq_forced[l] = 0;
            end
          end
        end
      end

      // A request may serve its snapshot only when it is forced from a low debt, and the debt
      // that holds the next bank can come and go while it stays forced
      if (rq_valid[l] && !rq_forced[l] && now - rq_start[l] > ph.forced_after) begin
        rq_forced[l] = 1;
        rq_serve[l]  = $urandom_range(99) < ph.serve_pct;
        rq_hold[l]   = $urandom_range(99) < ph.hold_pct;
      end else if (rq_forced[l] && $urandom_range(199) == 0) begin
        rq_hold[l] = $urandom_range(99) < ph.hold_pct;
      end
      if (rq_valid[l] && rq_forced[l] && now - rq_start[l] > ph.forced_after + 3000) begin
        int b;
        string why;
        b = bank.index(l, rq_bank[l]);
        void'(bank.refpb_legal(b, now + 1, why));
        $display("  why: %s pre_at %0d last_act %0d ref_until %0d chan %0d", why, bank.pre_at[b],
                 bank.last_act[b], bank.ref_until[b], bank.chan_until);
        $display(
            "  refresh target layer %0d bank %0d: open %0d pre_ok %0d refpb_ok %0d serve %0d close %0d",
            l, rq_bank[l], bank.open[b], pre_ok[b], refpb_ok[b], ref_model.serve[l],
            ref_model.close_phase[l]);
        fail($sformatf("forced refresh of layer %0d not served", l));
      end
      if (!rq_valid[l] && ph.refresh_permille > 0 && $urandom_range(
              999
          ) < ph.refresh_permille) begin
        rq_valid[l]  = 1;
        rq_forced[l] = 0;
        // All-bank mode keeps the pointer that per-bank mode left, so a REFAB can meet any pointer bank
        rq_bank[l]   = $urandom_range(15);
        rq_start[l]  = now;
      end
    end
  endfunction

  // A bank held after the bank of a closing refresh gets no activate and no column command. Stage 1
  // decided this cycle's commands on the request of two cycles ago, and the fast path on the close
  // of the cycle before, so the request must have stayed forced, without serve and with the hold,
  // on one bank through both.
  function automatic void hold_check(lmc_cmd_issue_t c);
    int layers;
    layers = ph.merged ? 1 : (1 << ph.layers_log2);
    for (int l = 0; l < layers; l++) begin
      int held;
      if (ph.all_bank) break;
      if (!(ref_req_prev[l].valid && ref_req_prev[l].forced && !ref_req_prev[l].serve &&
            ref_req_prev[l].hold_next)) continue;
      if (!(ref_req[l].valid && ref_req[l].forced && !ref_req[l].serve && ref_req[l].hold_next &&
            (ref_req[l].bank == ref_req_prev[l].bank))) continue;
      held = (int'(ref_req[l].bank) + 1) % 16;
      stat_hold_cycles++;
      foreach (queue.rd[i]) begin
        if (queue.rd[i].valid && (queue.rd[i].bank == l * 16 + held)) stat_hold_waits++;
      end
      foreach (queue.wr[i]) begin
        if (queue.wr[i].valid && (queue.wr[i].bank == l * 16 + held)) stat_hold_waits++;
      end
      for (int p = 0; p < 2; p++) begin
        if (c.row[p].valid && (c.row[p].op == LMC_ROW_ACT) && (ph.merged || (int'(c.row[p].layer) == l)) &&
            (int'(c.row[p].bank) == held)) begin
          fail($sformatf("ACT to bank %0d of layer %0d, held after the refresh of bank %0d", held, l,
                         ref_req[l].bank));
        end
      end
      if (c.col.valid && (ph.merged || (int'(c.col.layer) == l)) && (int'(c.col.bank) == held)) begin
        fail($sformatf("column command to bank %0d of layer %0d, held after the refresh of bank %0d", held, l,
                       ref_req[l].bank));
      end
    end
    ref_req_prev = ref_req;
  endfunction

  // Queue view for this cycle
  function automatic void drive_view();
    int     margin;
    bit     rd_alloc[RD_ENTRIES];
    longint rd_seq  [RD_ENTRIES];
    bit     wr_alloc[WR_ENTRIES];
    longint wr_seq  [WR_ENTRIES];
    logic [RD_ENTRIES-1:0] older_rd;
    logic [WR_ENTRIES-1:0] older_wr;
    lmc_sched_ent_t        view;
    margin = refresh_margin();

    // Copy the ages once, since the older matrices read every pair of entries
    for (int j = 0; j < RD_ENTRIES; j++) begin
      rd_alloc[j] = queue.rd[j].alloc;
      rd_seq[j]   = queue.rd[j].seq;
    end
    for (int j = 0; j < WR_ENTRIES; j++) begin
      wr_alloc[j] = queue.wr[j].alloc;
      wr_seq[j]   = queue.wr[j].seq;
    end
    for (int i = 0; i < RD_ENTRIES; i++) begin
      tb_entry_t e;
      e = queue.rd[i];
      view = '0;
      view.valid = e.valid;
      view.bank = e.bank[6:0];
      view.row = e.row[15:0];
      view.col = e.col[5:0];
      view.qos_high = e.qos;
      view.past_cap = e.alloc && (now - e.enq >= ph.age_cap);
      view.row_state = !bank.open[e.bank] ? LMC_ROWST_CLOSED :
                       (bank.open_row[e.bank] == e.row) ? LMC_ROWST_HIT : LMC_ROWST_CONFLICT;
      rd_ent[i] = view;
      rd_due[i] = e.alloc && (now - e.enq + margin >= ph.age_cap);
      for (int j = 0; j < RD_ENTRIES; j++) begin
        older_rd[j] = e.alloc && rd_alloc[j] && rd_seq[j] < e.seq;
      end
      rd_older[i] = older_rd;
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      tb_entry_t e;
      e = queue.wr[i];
      view = '0;
      view.valid = e.valid;
      view.fill = e.fill;
      view.bank = e.bank[6:0];
      view.row = e.row[15:0];
      view.col = e.col[5:0];
      view.qos_high = e.qos;
      view.past_cap = e.alloc && (now - e.enq >= ph.age_cap);
      view.row_state = !bank.open[e.bank] ? LMC_ROWST_CLOSED :
                       (bank.open_row[e.bank] == e.row) ? LMC_ROWST_HIT : LMC_ROWST_CONFLICT;
      wr_ent[i] = view;
      wr_due[i] = e.alloc && (now - e.enq + margin >= ph.age_cap);
      for (int j = 0; j < WR_ENTRIES; j++) begin
        older_wr[j] = e.alloc && wr_alloc[j] && wr_seq[j] < e.seq;
      end
      wr_older[i] = older_wr;
    end
    drive_same_bank();
    wr_count = 7'(queue.wr_count());
    rd_count = 7'(queue.rd_count());

    // Address-map register: only the idle probe presents a request there
    map_valid    = (probe_state == 2) && (now == probe_cycle);
    map_rd_ready = 1'b1;
    map_req      = '0;
    rd_free      = '0;
    if (map_valid) begin
      map_req.kind                = LMC_REQ_HOST_RD;
      map_req.addr.layer          = LMC_LAYER_W'(probe_bank / 16);
      map_req.addr.bank_group     = LMC_BG_W'((probe_bank % 16) >> LMC_BA_W);
      map_req.addr.bank           = LMC_BA_W'(probe_bank % 16);
      map_req.addr.row            = LMC_ROW_W'(probe_row);
      map_req.addr.col            = LMC_COL_W'(probe_col);
      rd_free                     = RD_IDX_W'(probe_entry);
    end
  endfunction

  // Same-bank matrices from the banks that the queue model allocated. A pair with a free entry gets an arbitrary
  // bit, like the stale bits that a freed entry leaves in the queue.
  function automatic void drive_same_bank();
    bit stale;
    stale = now[0];
    for (int i = 0; i < RD_ENTRIES; i++) begin
      for (int j = 0; j < RD_ENTRIES; j++) begin
        rd_same[i][j] = (queue.rd[i].alloc && queue.rd[j].alloc) ? (queue.rd[i].bank == queue.rd[j].bank) :
                                                                    stale ^ i[0] ^ j[1];
      end
      for (int j = 0; j < WR_ENTRIES; j++) begin
        rw_same[i][j] = (queue.rd[i].alloc && queue.wr[j].alloc) ? (queue.rd[i].bank == queue.wr[j].bank) :
                                                                    stale ^ i[1] ^ j[0];
      end
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      for (int j = 0; j < WR_ENTRIES; j++) begin
        wr_same[i][j] = (queue.wr[i].alloc && queue.wr[j].alloc) ? (queue.wr[i].bank == queue.wr[j].bank) :
                                                                    stale ^ i[0] ^ j[0];
      end
    end
  endfunction

  // Hand the same view to the reference model
  function automatic void load_reference(lmc_cmd_issue_t c);
    ref_in_t in;
    ref_model.ent.delete();
    for (int i = 0; i < RD_ENTRIES; i++) begin
      ref_entry_t e;
      e.valid    = rd_ent[i].valid;
      e.wq       = 0;
      e.index    = i;
      e.fill     = 0;
      e.bank     = queue.rd[i].bank;
      e.row      = queue.rd[i].row;
      e.col      = queue.rd[i].col;
      e.state    = rd_ent[i].row_state;
      e.qos      = rd_ent[i].qos_high;
      e.past_cap = rd_ent[i].past_cap;
      e.due      = rd_due[i];
      e.seq      = queue.rd[i].seq;
      ref_model.ent.push_back(e);
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      ref_entry_t e;
      e.valid    = wr_ent[i].valid;
      e.wq       = 1;
      e.index    = i;
      e.fill     = wr_ent[i].fill;
      e.bank     = queue.wr[i].bank;
      e.row      = queue.wr[i].row;
      e.col      = queue.wr[i].col;
      e.state    = wr_ent[i].row_state;
      e.qos      = wr_ent[i].qos_high;
      e.past_cap = wr_ent[i].past_cap;
      e.due      = wr_due[i];
      e.seq      = queue.wr[i].seq;
      ref_model.ent.push_back(e);
    end
    in.cfg           = cfg;
    in.cmd           = c;
    in.act_ok        = act_ok_prev;
    in.pre_ok        = pre_ok_prev;
    in.rd_ok         = rd_ok_prev;
    in.wr_ok         = wr_ok_prev;
    in.refpb_ok      = refpb_ok_prev;
    in.refab_ok      = refab_ok_prev;
    in.chan_ok       = chan_ok_prev;
    in.open          = open_table;
    in.all_closed    = all_closed;
    in.slot_rd_ok    = slot_rd_ok_prev;
    in.slot_wr_ok    = slot_wr_ok_prev;
    in.la_act_ok     = act_ok;
    in.la_pre_ok     = pre_ok;
    in.la_rd_ok      = rd_ok;
    in.la_wr_ok      = wr_ok;
    in.la_slot_rd_ok = slot_rd_ok;
    in.la_slot_wr_ok = slot_wr_ok;
    in.map_valid     = map_valid;
    in.map_rd_ready  = map_rd_ready;
    in.map_read      = 1;
    in.map_bank      = (ph.merged ? 0 : int'(map_req.addr.layer)) * 16 +
                       int'({map_req.addr.bank_group, map_req.addr.bank});
    in.map_row       = map_req.addr.row;
    in.map_col       = map_req.addr.col;
    in.rd_count      = rd_count;
    in.rd_free       = rd_free;
    foreach (in.open_row[b]) in.open_row[b] = open_row_table[b];
    in.ref_req    = ref_req;
    in.init_cmd   = init_cmd;
    in.seq_cmd    = seq_cmd;
    in.pwr_cmd    = pwr_cmd;
    in.powerdown  = pwr_powerdown;
    in.wake       = host_wake;
    in.quiesce    = seq_quiesce || init_quiesce || pwr_quiesce;
    in.wr_count   = wr_count;
    in.wr_entries = WR_ENTRIES;
    ref_model.in  = in;
  endfunction

  // Idle fast path: an idle row-hit read in the address-map register is picked in the cycle it is enqueued
  int unsigned probe_col;

  function automatic void probe_hook();
    int layer;
    if (ph.kind != PHASE_IDLE) return;
    layer = probe_bank / 16;
    case (probe_state)
      0: begin
        if (queue.empty() && pwr_idle && pwr_step == 0) begin
          probe_bank = (ph.merged ? 0 : $urandom_range((1 << ph.layers_log2) - 1)) * 16 +
              $urandom_range(15);
          probe_row = $urandom_range(7);
          probe_entry = queue.add(now, 0, 0, probe_bank, probe_row, 0);
          probe_state = 1;
          probe_delay = $urandom_range(ph.probe_wait);
        end
      end
      1: begin
        int group;
        group = (ph.merged && ph.layers_log2 == 3) ? (slot_rd_ok_prev[1] ? 1 : 0) : 0;
        if (queue.empty() && !view_any_prev && pwr_idle && bank.open[probe_bank] &&
            bank.open_row[probe_bank] == probe_row && rd_ok_prev[probe_bank] &&
            slot_rd_ok_prev[ph.merged ? group : layer] && !pwr_cmd.valid && !issue.row[0].valid &&
            !issue.row[1].valid && !issue.col.valid && probe_delay > 0) begin
          probe_delay--;
        end else if (queue.empty() && !view_any_prev && pwr_idle && bank.open[probe_bank] &&
            bank.open_row[probe_bank] == probe_row && rd_ok_prev[probe_bank] &&
            slot_rd_ok_prev[ph.merged ? group : layer] && !pwr_cmd.valid && !issue.row[0].valid &&
            !issue.row[1].valid && !issue.col.valid) begin
          probe_entry = queue.free_slot(0);
          probe_col   = ($urandom_range(63) & ~1) | group;
          probe_cycle = now;
          probe_state = 2;
        end else if (queue.empty() && !bank.open[probe_bank]) begin
          probe_state = 0;
        end
      end
      default: ;
    endcase
  endfunction

  // Enqueue the probe read at the end of the cycle it was presented
  function automatic void probe_enqueue();
    if (ph.kind != PHASE_IDLE || probe_state != 2 || now != probe_cycle + 1) return;
    queue.add_at(now - 1, probe_entry, probe_bank, probe_row, probe_col);
  endfunction

  function automatic void probe_check();
    if (ph.kind != PHASE_IDLE || probe_state != 2) return;
    if (now == probe_cycle) begin
      if (!(pick.valid && pick.fast && pick.src == LMC_SRC_READ && pick.entry == probe_entry)) begin
        fail("idle row-hit read not picked in the cycle it was enqueued");
      end
    end else if (now == probe_cycle + 1) begin
      if (!(issue.col.valid && issue.col_src == LMC_SRC_READ && issue.col_entry == probe_entry)) begin
        fail("idle row-hit read not issued the cycle after it was enqueued");
      end
      probe_done++;
      probe_state = 0;
    end
  endfunction

  // Quiesce, self-refresh and mode-register writes through the maintenance ports
  bit     init_taken;
  bit     seq_taken;
  bit     pwr_taken;
  int     maint_step;
  longint maint_since;
  int     maint_rounds;
  int     pwr_step;
  int     pwr_rounds;
  int     pwr_route;
  int     wake_rounds;

  function automatic lmc_row_cmd_t chan_cmd(lmc_row_op_e op, int mr_addr, int mr_data);
    lmc_row_cmd_t r;
    r            = '0;
    r.valid      = 1'b1;
    r.op         = op;
    r.all_layers = 1'b1;
    r.mr_addr    = 8'(mr_addr);
    r.mr_data    = 8'(mr_data);
    return r;
  endfunction

  function automatic void maint_hook();
    if (seq_taken) seq_cmd = '0;
    if (init_taken) init_cmd = '0;
    if (pwr_taken) pwr_cmd = '0;

    // Power-down entry and exit between idle probes. The exit comes either from the refresh unit's request
    // or from a host wake seen while the power-down flag is set, sometimes with both at once.
    if (ph.kind == PHASE_IDLE) begin
      host_wake = 1'b0;
      if (pwr_step == 0 && probe_state == 0 && pwr_idle && queue.empty() && !bank.power &&
          $urandom_range(
              99
          ) < 20) begin
        pwr_cmd     = chan_cmd(LMC_ROW_PDE, 0, 0);
        pwr_step    = 1;
        pwr_route   = $urandom_range(2);
        maint_since = now;
      end else if (pwr_step == 1 && !pwr_cmd.valid && now - maint_since > 8) begin
        if (pwr_route == 0) begin
          pwr_cmd  = chan_cmd(LMC_ROW_PDX, 0, 0);
          pwr_step = 2;
        end else begin
          host_wake = 1'b1;
          if (pwr_route == 2) pwr_cmd = chan_cmd(LMC_ROW_PDX, 0, 0);
          pwr_step = 3;
        end
      end else if (pwr_step == 2 && !pwr_cmd.valid) begin
        pwr_step = 0;
        pwr_rounds++;
      end else if (pwr_step == 3) begin
        if (bank.power == 0 && !pwr_cmd.valid) begin
          pwr_step = 0;
          pwr_rounds++;
          wake_rounds++;
        end else if (bank.power == 1) begin
          host_wake = 1'b1;
        end
      end
      if (pwr_step != 0 && now - maint_since > 200) begin
        fail("power-down entry or exit stuck");
      end
      return;
    end
    if (ph.kind != PHASE_QUIESCE) return;

    // Quiesce, then self-refresh and mode-register writes through the init and sequencer ports
    case (maint_step)
      0: begin
        if (now - maint_since > 300) begin
          seq_quiesce = 1'b1;
          maint_step  = 1;
          maint_since = now;
        end
      end
      1: begin
        if (quiesced) begin
          init_cmd    = chan_cmd(LMC_ROW_MRW, 8'h21, maint_rounds);
          seq_cmd     = chan_cmd(LMC_ROW_SRE, 0, 0);
          maint_step  = 2;
          maint_since = now;
        end else if (now - maint_since > 600) begin
          fail("quiesce did not complete");
        end
      end
      2: begin
        if (!seq_cmd.valid && !init_cmd.valid && now - maint_since > 20) begin
          seq_cmd    = chan_cmd(LMC_ROW_SRX, 0, 0);
          maint_step = 3;
        end
      end
      3: begin
        if (!seq_cmd.valid) begin
          seq_cmd    = chan_cmd(LMC_ROW_MRW, 8'h03, maint_rounds);
          maint_step = 4;
        end
      end
      4: begin
        if (!seq_cmd.valid) begin
          seq_quiesce = 1'b0;
          maint_step  = 0;
          maint_since = now;
          maint_rounds++;
        end
      end
      default: ;
    endcase
    if (maint_step != 0 && now - maint_since > 2000) begin
      fail("maintenance step stuck");
    end
  endfunction

  // Print the state around the oldest waiting entry
  function automatic void describe_oldest();
    foreach (ref_model.ent[i]) begin
      ref_entry_t e;
      int         l;
      e = ref_model.ent[i];
      l = e.bank / 16;
      if (e.valid && now - (e.wq ? queue.wr[e.index].enq : queue.rd[e.index].enq) > ph.starve_limit) begin
        $display(
            "  oldest: %s entry %0d fill %0d bank %0d row %0d state %0d cap %0d due %0d qos %0d",
            e.wq ? "write" : "read", e.index, e.fill, e.bank, e.row, e.state, e.past_cap, e.due,
            e.qos);
        $display("  mode_write %0d count %0d col_hold %0d pre_veto %0d served %0d open %0d open_row %0d",
                 ref_model.mode_write, ref_model.count, ref_model.pol_col_hold[e.bank],
                 ref_model.pol_pre_veto[e.bank], ref_model.served[e.bank], bank.open[e.bank],
                 bank.open_row[e.bank]);
        $display(
            "  ready act %0d pre %0d rd %0d wr %0d slot rd %0d wr %0d; refresh layer %0d valid %0d forced %0d bank %0d serve %0d close %0d",
            act_ok[e.bank], pre_ok[e.bank], rd_ok[e.bank], wr_ok[e.bank], slot_rd_ok[l],
            slot_wr_ok[l], l, ref_req[l].valid, ref_req[l].forced, ref_req[l].bank,
            ref_model.serve[l], ref_model.close_phase[l]);
        break;
      end
    end
  endfunction

  // Column commands to each bank that pass an older in-direction request of their queue for another row of it,
  // against HIT_LIMIT; and commands in the issue register that change a bank that the previous view had entries
  // for. Whether a hit passes is taken from the view of the cycle before its command is in the issue register.
  int     streak           [LMC_BANKS_MAX];
  bit     rd_passes        [RD_ENTRIES];
  bit     wr_passes        [WR_ENTRIES];
  int     streak_max;
  bit     prev_bank_used   [LMC_BANKS_MAX];
  longint stat_stale;

  // Find the hits that pass an older in-direction request of their queue for another row of their bank. The
  // entries are copied to queues first, so that the pairwise loops are not unrolled.
  function automatic void mark_passes(bit rd_dir);
    lmc_sched_ent_t view[$];
    longint         seq [$];
    for (int q = 0; q < 2; q++) begin
      int count;
      count = (q == 0) ? RD_ENTRIES : WR_ENTRIES;
      view.delete();
      seq.delete();
      for (int i = 0; i < count; i++) begin
        view.push_back((q == 0) ? rd_ent[i] : wr_ent[i]);
        seq.push_back((q == 0) ? queue.rd[i].seq : queue.wr[i].seq);
      end
      foreach (view[i]) begin
        bit in_dir_i;
        bit passes;
        in_dir_i = (q == 0) ? rd_dir : (rd_dir == view[i].fill);
        passes   = 0;
        if (view[i].valid && in_dir_i && view[i].row_state == LMC_ROWST_HIT) begin
          foreach (view[j]) begin
            bit in_dir_j;
            in_dir_j = (q == 0) ? rd_dir : (rd_dir == view[j].fill);
            if (view[j].valid && in_dir_j && view[j].row_state == LMC_ROWST_CONFLICT &&
                view[j].bank == view[i].bank && seq[j] < seq[i])
              passes = 1;
          end
        end
        if (q == 0) rd_passes[i] = passes;
        else wr_passes[i] = passes;
      end
    end
  endfunction

  function automatic void policy_checks(lmc_cmd_issue_t c);
    bit conflict[LMC_BANKS_MAX];
    bit used    [LMC_BANKS_MAX];
    int allowed;
    int col_bank;
    bit passed;
    bit rd_dir;
    allowed  = ph.hit_limit + 1 + ((ph.merged && ph.t_ccd_l <= 1) ? 1 : 0);
    col_bank = c.col.valid ? (ph.merged ? 0 : int'(c.col.layer)) * 16 + int'(c.col.bank) : -1;
    foreach (conflict[b]) begin
      conflict[b] = 0;
      used[b]     = 0;
    end
    for (int i = 0; i < RD_ENTRIES; i++) begin
      if (rd_ent[i].valid) begin
        used[rd_ent[i].bank] = 1;
        if (!ref_model.mode_write && rd_ent[i].row_state == LMC_ROWST_CONFLICT) conflict[rd_ent[i].bank] = 1;
      end
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      if (wr_ent[i].valid) begin
        used[wr_ent[i].bank] = 1;
        if ((ref_model.mode_write == !wr_ent[i].fill) && wr_ent[i].row_state == LMC_ROWST_CONFLICT)
          conflict[wr_ent[i].bank] = 1;
      end
    end
    passed = c.col.valid && ((c.col_src == LMC_SRC_READ) ? rd_passes[c.col_entry % RD_ENTRIES] :
                                                            wr_passes[c.col_entry % WR_ENTRIES]);
    rd_dir = !ref_model.mode_write;
    mark_passes(rd_dir);
    for (int b = 0; b < LMC_BANKS_MAX; b++) begin
      if (!open_table[b] || !conflict[b] || cfg.sched.in_order || order_since < 4) begin
        streak[b] = 0;
      end else if (col_bank == b && passed) begin
        streak[b]++;
      end
      if (streak[b] > streak_max) streak_max = streak[b];
      if (ph.hit_limit > 0 && streak[b] > allowed) begin
        fail($sformatf("bank %0d served %0d column commands that passed an older request, HIT_LIMIT %0d", b,
                       streak[b], ph.hit_limit));
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (c.row[p].valid && c.row[p].op inside {LMC_ROW_ACT, LMC_ROW_PRE}) begin
        if (prev_bank_used[(ph.merged ? 0 : int'(c.row[p].layer)) * 16 + int'(c.row[p].bank)]) stat_stale++;
      end
    end
    if (c.col.valid && c.col.auto_pre && prev_bank_used[col_bank]) stat_stale++;
    prev_bank_used = used;
  endfunction

  // One controller cycle
  task automatic step();
    lmc_cmd_issue_t c;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    now++;
    total_cycles++;
    if (total_cycles > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
    end
    c = issue;

    // Compare what was registered with the reference
    if (expect_valid && use_reference) begin
      for (int p = 0; p < 2; p++) begin
        if (!same_row(c.row[p], expected.row[p])) begin
          fail($sformatf(
               "row port %0d: got %s, expected %s (source %0d)", p, row_text(c.row[p]),
               row_text(expected.row[p]), expected_kind[p]));
        end
      end
      if (!same_col(c, expected)) begin
        fail($sformatf("column: got %s, expected %s", col_text(c), col_text(expected)));
      end
      checks_passed++;
    end

    compute_state();
    pwr_powerdown = bank.power == 1;
    check_issue(c);
    compute_ready();
    hold_check(c);
    update_refresh(c);
    probe_enqueue();
    queue.advance(now, last_pick, 1'b1);
    if (traffic_on) begin
      queue.arrive(now);
    end
    maint_hook();
    if (running) begin
      probe_hook();
    end

    // Change SCHED.IN_ORDER under traffic, as a commit at a cycle boundary does
    order_flip_now = ph.order_period > 0 && running && now > 0 && now % ph.order_period == 0;
    if (order_flip_now) begin
      cfg.sched.in_order = !cfg.sched.in_order;
      stat_order_flips++;
      order_since = 0;
    end else if (order_since < 1000) begin
      order_since++;
    end
    drive_view();
    policy_checks(c);

    // Let the pick settle, then check it
    #3;
    load_reference(c);
    ref_model.compute();
    if (use_reference && (u_dut.cmd_d.col.valid != ref_model.exp_cmd.col.valid ||
                          (u_dut.cmd_d.col.valid && u_dut.cmd_d.col_entry != ref_model.exp_cmd.col_entry))) begin
      $display("  column about to load: rtl v%0d src%0d e%0d, ref v%0d src%0d e%0d; mode rtl %0d/%0d ref %0d/%0d",
               u_dut.cmd_d.col.valid, u_dut.cmd_d.col_src, u_dut.cmd_d.col_entry, ref_model.exp_cmd.col.valid,
               ref_model.exp_cmd.col_src, ref_model.exp_cmd.col_entry, u_dut.mode_write_s0, u_dut.mode_write_q,
               ref_model.mode_write, ref_model.stage_mode);
      for (int i = 0; i < RD_ENTRIES; i++) begin
        if (u_dut.rd_stage_q[i].col_cand || u_dut.rd_col_cand[i])
          $display("  rd %0d: stage col %0d cand %0d bank %0d class %0d%0d", i, u_dut.rd_stage_q[i].col_cand,
                   u_dut.rd_col_cand[i], u_dut.rd_stage_q[i].bank, u_dut.rd_stage_q[i].urgent,
                   u_dut.rd_stage_q[i].qos);
      end
      for (int i = 0; i < WR_ENTRIES; i++) begin
        if (u_dut.wr_stage_q[i].col_cand || u_dut.wr_col_cand[i])
          $display("  wr %0d: stage col %0d cand %0d bank %0d class %0d%0d", i, u_dut.wr_stage_q[i].col_cand,
                   u_dut.wr_col_cand[i], u_dut.wr_stage_q[i].bank, u_dut.wr_stage_q[i].urgent,
                   u_dut.wr_stage_q[i].qos);
      end
      foreach (ref_model.cand_col[i]) begin
        if (ref_model.cand_col[i] || ref_model.stage[ref_model.key(ref_model.ent[i])].col)
          $display("  ref %s %0d bank %0d: stage col %0d cand %0d", ref_model.ent[i].wq ? "wr" : "rd",
                   ref_model.ent[i].index, ref_model.ent[i].bank,
                   ref_model.stage[ref_model.key(ref_model.ent[i])].col, ref_model.cand_col[i]);
      end
      $display("  issue register: %s", col_text(c));
      fail("column pick differs from the reference");
    end
    if (use_reference) begin
      if (pwr_idle !== ref_model.pwr_idle) fail("sched_pwr_idle differs from the reference");
      if (pick !== ref_model.exp_pick && (pick.valid || ref_model.exp_pick.valid)) begin
        fail($sformatf(
             "pick: got v%0d src%0d e%0d, expected v%0d src%0d e%0d",
             pick.valid,
             pick.src,
             pick.entry,
             ref_model.exp_pick.valid,
             ref_model.exp_pick.src,
             ref_model.exp_pick.entry
             ));
      end
      if (init_ready !== ref_model.exp_init_ready || seq_ready !== ref_model.exp_seq_ready ||
          pwr_ready !== ref_model.exp_pwr_ready) begin
        fail("maintenance ready differs from the reference");
      end
      if (quiesced !== ref_model.exp_quiesced)
        fail("sched_all_quiesced differs from the reference");
    end
    if (use_reference) begin
      for (int p = 0; p < 2; p++) begin
        if (!same_row(u_dut.cmd_d.row[p], ref_model.exp_cmd.row[p])) begin
          $display("  mode rtl %0d/%0d ref %0d/%0d", u_dut.mode_write_s0, u_dut.mode_write_q,
                   ref_model.mode_write, ref_model.stage_mode);
          for (int i = 0; i < RD_ENTRIES; i++) begin
            if (u_dut.rd_stage_q[i].row_cand || u_dut.rd_row_cand[i])
              $display("  rd %0d: stage row %0d cand %0d bank %0d act %0d class %0d%0d", i,
                       u_dut.rd_stage_q[i].row_cand, u_dut.rd_row_cand[i], u_dut.rd_stage_q[i].bank,
                       u_dut.rd_stage_q[i].act, u_dut.rd_stage_q[i].urgent, u_dut.rd_stage_q[i].qos);
          end
          for (int i = 0; i < WR_ENTRIES; i++) begin
            if (u_dut.wr_stage_q[i].row_cand || u_dut.wr_row_cand[i])
              $display("  wr %0d: stage row %0d cand %0d bank %0d act %0d class %0d%0d", i,
                       u_dut.wr_stage_q[i].row_cand, u_dut.wr_row_cand[i], u_dut.wr_stage_q[i].bank,
                       u_dut.wr_stage_q[i].act, u_dut.wr_stage_q[i].urgent, u_dut.wr_stage_q[i].qos);
          end
          foreach (ref_model.cand_row[i]) begin
            if (ref_model.cand_row[i])
              $display("  ref cand %s %0d bank %0d", ref_model.ent[i].wq ? "wr" : "rd", ref_model.ent[i].index,
                       ref_model.ent[i].bank);
          end
          fail($sformatf("row port %0d about to load %s, expected %s (source %0d)", p,
                         row_text(u_dut.cmd_d.row[p]), row_text(ref_model.exp_cmd.row[p]),
                         ref_model.row_kind[p]));
        end
      end
    end
    probe_check();
    if (order_flip_now && pick.valid) stat_order_picks++;
    init_taken   = init_ready;
    seq_taken    = seq_ready;
    pwr_taken    = pwr_ready;
    expected     = ref_model.exp_cmd;
    expected_kind = ref_model.row_kind;
    expect_valid = 1;
    ref_model.commit();
    last_pick = pick;
    view_any_prev = 0;
    for (int i = 0; i < RD_ENTRIES; i++) view_any_prev |= rd_ent[i].valid;
    for (int i = 0; i < WR_ENTRIES; i++) view_any_prev |= wr_ent[i].valid;
    if (ph.starve_limit > 0 && queue.oldest_valid(now) > ph.starve_limit) begin
      describe_oldest();
      fail($sformatf("an entry waited %0d cycles", queue.oldest_valid(now)));
    end
  endtask

  task automatic reset_dut();
    rst_n        = 1'b0;
    rd_ent       = '0;
    wr_ent       = '0;
    rd_older     = '0;
    wr_older     = '0;
    rd_same      = '0;
    wr_same      = '0;
    rw_same      = '0;
    rd_due       = '0;
    wr_due       = '0;
    wr_count     = '0;
    act_ok       = '0;
    pre_ok       = '0;
    rd_ok        = '0;
    wr_ok        = '0;
    refpb_ok     = '0;
    refab_ok     = '0;
    chan_ok      = '0;
    open_table   = '0;
    all_closed   = 1'b1;
    slot_rd_ok   = '0;
    slot_wr_ok   = '0;
    ref_req      = '0;
    pwr_cmd      = '0;
    pwr_powerdown = 1'b0;
    host_wake    = 1'b0;
    seq_cmd      = '0;
    init_cmd     = '0;
    seq_quiesce  = 1'b0;
    init_quiesce = 1'b0;
    pwr_quiesce  = 1'b0;
    repeat (3) @(posedge clk);
  endtask

  task automatic run_phase(phase_t p);
    longint start_cycles;
    ph  = p;
    cfg = make_cfg(p);
    reset_dut();
    bank                    = new(cfg.timing[cfg.timing_sel], p.merged, p.layers_log2);
    slots                   = new(cfg.timing[cfg.timing_sel], p.merged, p.layers_log2);
    queue                   = new(RD_ENTRIES, WR_ENTRIES);
    ref_model               = new();
    queue.layers            = 1 << p.layers_log2;
    queue.merged            = p.merged;
    queue.knobs.rd_pct      = p.rd_pct;
    queue.knobs.wr_pct      = p.wr_pct;
    queue.knobs.wr_max      = p.wr_max;
    queue.knobs.fill_pct    = p.fill_pct;
    queue.knobs.wait_pct    = p.wait_pct;
    queue.knobs.qos_pct     = p.qos_pct;
    queue.knobs.banks_used  = p.banks_used;
    queue.knobs.rows_used   = p.rows_used;
    queue.knobs.layers_used = p.layers_used;
    now                     = -1;
    expect_valid            = 0;
    last_pick               = '0;
    stat_cols               = 0;
    stat_rows               = 0;
    stat_refresh            = 0;
    stat_back_to_back       = 0;
    stat_order_flips        = 0;
    stat_order_picks        = 0;
    order_flip_now          = 0;
    order_since             = 1000;
    prev_col                = 0;
    probe_state             = 0;
    probe_done              = 0;
    maint_step              = 0;
    maint_since             = 0;
    maint_rounds            = 0;
    pwr_step                = 0;
    pwr_rounds              = 0;
    wake_rounds             = 0;
    streak_max              = 0;
    stat_stale              = 0;
    foreach (rd_passes[i]) rd_passes[i] = 0;
    foreach (wr_passes[i]) wr_passes[i] = 0;
    foreach (streak[b]) begin
      streak[b]         = 0;
      prev_bank_used[b] = 0;
    end
    init_taken              = 0;
    seq_taken               = 0;
    pwr_taken               = 0;
    foreach (rq_valid[l]) begin
      rq_valid[l]  = 0;
      rq_forced[l] = 0;
      rq_serve[l]  = 0;
      rq_hold[l]   = 0;
      rq_bank[l]   = 0;
      rq_start[l]  = 0;
    end
    ref_req_prev     = '0;
    stat_hold_cycles = 0;
    stat_hold_waits  = 0;
    begin
      string org;
      string policy;
      org    = p.merged ? "merged" : "independent";
      policy = p.in_order ? "in-order" : "FR-FCFS";
      if (p.half_rate) org = {org, " half-rate"};
      if (p.all_bank) policy = {policy, " all-bank refresh"};
      $display("[%0d+%0d] phase %s: %0d layers %s, %s, %0d cycles", RD_ENTRIES, WR_ENTRIES, p.name,
               1 << p.layers_log2, org, policy, p.cycles);
    end
    start_cycles = total_cycles;
    traffic_on   = (p.kind != PHASE_IDLE);
    running      = 1;

    // Run the phase, then stop arrivals and drain
    begin
      int drain;
      drain = 0;
      while (running || !queue.empty() || seq_quiesce || seq_cmd.valid || init_cmd.valid || pwr_step != 0) begin
        if (!running && seq_quiesce && p.kind == PHASE_QUIESCE && maint_step == 0)
          seq_quiesce = 1'b0;
        step();
        if (running && (now + 1) % 5000 == 0) begin
          $display(
              "  cycle %0d: %0d columns, %0d row commands, %0d refreshes, %0d reference checks",
              now + 1, stat_cols, stat_rows, stat_refresh, checks_passed);
        end
        if (now + 1 >= p.cycles) begin
          running    = 0;
          traffic_on = 0;
        end
        if (!running) begin
          drain++;
          if (drain > 6000) fail("queues did not drain");
        end
      end
    end
    $display(
        "  done: %0d columns (%0d back to back), %0d row commands, %0d refreshes, worst read wait %0d, worst write wait %0d",
        stat_cols, stat_back_to_back, stat_rows, stat_refresh, queue.worst_rd_wait,
        queue.worst_wr_wait);

    // Phase-specific figures
    if (queue.issued_rd + queue.issued_wr == 0 && p.kind != PHASE_IDLE) fail("no traffic issued");
    if (p.kind == PHASE_R9) begin
      $display("  R9: worst read wait %0d against age cap %0d + 64", queue.worst_rd_wait,
               p.age_cap);
      if (queue.worst_rd_wait > p.age_cap + 64) fail("read waited longer than the age cap plus 64");
    end
    if (p.kind == PHASE_IDLE) begin
      $display("  idle fast path: %0d probes issued one cycle after enqueue, %0d power-down rounds, %0d on host wake",
               probe_done, pwr_rounds, wake_rounds);
      if (pwr_rounds < 3) fail("too few power-down rounds");
      if (wake_rounds < 1) fail("no power-down exit on host wake");
      if (probe_done < 10) fail("too few idle fast-path probes");
    end
    if (p.kind == PHASE_LIMIT) begin
      $display("  limit by age: %0d stage-1 column candidates held for passing an older request at the limit",
               ref_model.limit_holds);
      if (use_reference && ref_model.limit_holds == 0) fail("no hit was held for passing an older request");
    end
    if (p.kind == PHASE_OWED) begin
      $display("  owed hold: %0d direction changes with owed requests left after the hold ran out",
               ref_model.hold_releases);
      if (use_reference && ref_model.hold_releases == 0) fail("the owed hold never ran out");
    end
    if (p.kind == PHASE_QUIESCE) begin
      $display("  quiesce rounds with SRE, SRX and MRW: %0d", maint_rounds);
      if (maint_rounds < 3) fail("too few quiesce rounds");
    end
    $display("  fast-path picks predicted by the reference: %0d, idle or refresh precharges held off a fast read: %0d",
             ref_model.fast_picks, ref_model.r19_drops);
    $display("  longest column streak to a bank past an older waiting request: %0d (HIT_LIMIT %0d); commands on a bank that the previous view held entries for: %0d",
             streak_max, p.hit_limit, stat_stale);
    if (stat_stale < p.min_stale) fail("too few commands that change a bank under stage-1 policy bits");
    if (p.min_fresh > 0) begin
      $display("  bank-cycles in which a row kept its hits for its first column against a request of higher QoS: %0d",
               ref_model.fresh_keeps);
      if (ref_model.fresh_keeps < p.min_fresh) fail("no new row kept its hits against a higher-QoS request");
    end
    if (ref_model.r19_drops < p.min_r19) fail("no idle precharge met a fast-path read");
    if (p.kind == PHASE_RANDOM && p.min_stale > 0 && p.hit_limit > 0 && streak_max < p.hit_limit)
      fail("the hit-streak limit was never reached");
    if (p.order_period > 0) begin
      $display("  SCHED.IN_ORDER changed %0d times under traffic, %0d of them with a column pick in that cycle",
               stat_order_flips, stat_order_picks);
      if (stat_order_flips < 20 || stat_order_picks < 5) fail("too few in-order changes met a column pick");
    end
    if (stat_back_to_back < p.min_back_to_back)
      fail("merged organization issued no back-to-back column commands");
    if (p.refresh_permille > 0 && stat_refresh == 0) fail("no refresh issued");
    if (p.min_hold > 0) begin
      $display("  cycles with a bank held after a closing refresh: %0d, request-cycles waiting on a held bank: %0d",
               stat_hold_cycles, stat_hold_waits);
      if (stat_hold_waits < p.min_hold) fail("too few requests waited on a bank held after a closing refresh");
    end
    if (p.wr_high > WR_ENTRIES) begin
      $display("  turns to write mode at a full write queue with reads ready: %0d", ref_model.full_turns);
      if (use_reference && ref_model.full_turns == 0) fail("a full write queue never turned the direction");
    end
  endtask

  function automatic phase_t base_phase(string name, int layers_log2, bit merged);
    phase_t p;
    p.name             = name;
    p.kind             = PHASE_RANDOM;
    p.layers_log2      = layers_log2;
    p.merged           = merged;
    p.half_rate        = 0;
    p.in_order         = 0;
    p.all_bank         = 0;
    p.page_idle        = 24;
    p.age_cap          = 600;
    p.switch_after     = 4;
    p.wr_high          = WR_ENTRIES * 3 / 4;
    p.wr_low           = WR_ENTRIES / 4;
    p.refresh_permille = 8;
    p.forced_after     = 300;
    p.serve_pct        = 75;
    p.hold_pct         = 30;
    p.min_hold         = 0;
    p.throttle_pct     = 10;
    p.cycles           = 8000;
    p.rd_pct           = 25;
    p.wr_pct           = 15;
    p.wr_max           = 0;
    p.fill_pct         = 15;
    p.wait_pct         = 10;
    p.qos_pct          = 20;
    p.banks_used       = 6;
    p.rows_used        = 3;
    p.layers_used      = 8;
    p.t_ccd_s          = 1;
    p.t_ccd_l          = 2;
    p.hit_limit        = 8;
    p.probe_wait       = 0;
    p.starve_limit     = 4000;
    p.min_back_to_back = 0;
    p.min_stale        = 0;
    p.min_r19          = 0;
    p.order_period     = 0;
    p.min_fresh        = 0;
    return p;
  endfunction

  initial begin
    phase_t p;
    phase_t phases[$];
    string  only;
    int     seed;
    int     parts;
    int     part;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    use_reference = !$test$plusargs("no_ref");
    if (!use_reference) begin
      $display("reference comparison off: checking command legality and directed figures only");
    end
    void'($urandom(seed));
    $display("tb_scheduler: %0d read and %0d write entries, seed %0d", RD_ENTRIES, WR_ENTRIES,
             seed);
    total_cycles  = 0;
    checks_passed = 0;

    // Random traffic in every organization
    phases.push_back(base_phase("indep4", 2, 0));
    phases.push_back(base_phase("indep8", 3, 0));
    phases.push_back(base_phase("indep2", 1, 0));
    phases.push_back(base_phase("merged4", 2, 1));
    phases.push_back(base_phase("merged8", 3, 1));
    p = base_phase("merged2-half", 1, 1);
    p.half_rate = 1;
    phases.push_back(p);
    p = base_phase("indep4-half", 2, 0);
    p.half_rate = 1;
    phases.push_back(p);
    p = base_phase("indep8-half", 3, 0);
    p.half_rate = 1;
    phases.push_back(p);

    // Policies
    p          = base_phase("in-order", 2, 0);
    p.in_order = 1;
    p.rd_pct   = 10;
    p.wr_pct   = 6;
    phases.push_back(p);
    p              = base_phase("in-order-toggle", 2, 0);
    p.order_period = 37;
    phases.push_back(p);
    p = base_phase("closed-page", 2, 0);
    p.page_idle = 0;
    phases.push_back(p);
    p                  = base_phase("all-bank-refresh", 2, 0);
    p.all_bank         = 1;
    p.refresh_permille = 3;
    p.forced_after     = 60;
    p.age_cap          = 200;
    phases.push_back(p);
    p                  = base_phase("all-bank-merged", 2, 1);
    p.all_bank         = 1;
    p.refresh_permille = 3;
    p.forced_after     = 60;
    p.age_cap          = 200;
    phases.push_back(p);
    p              = base_phase("overload", 2, 0);
    p.rd_pct       = 60;
    p.wr_pct       = 45;
    p.age_cap      = 150;
    p.starve_limit = 10000;
    phases.push_back(p);
    p = base_phase("qos-and-cap", 3, 0);
    p.qos_pct = 50;
    p.age_cap = 120;
    p.rows_used = 6;
    p.min_fresh = 20;
    phases.push_back(p);

    // R4: exact readiness, back-to-back candidates to one layer and one bank
    p              = base_phase("r4-one-layer", 2, 0);
    p.throttle_pct = 0;
    p.layers_used  = 1;
    p.banks_used   = 16;
    p.rows_used    = 4;
    p.rd_pct       = 70;
    p.wr_pct       = 40;
    phases.push_back(p);
    p              = base_phase("r4-one-bank", 2, 0);
    p.throttle_pct = 0;
    p.layers_used  = 1;
    p.banks_used   = 1;
    p.rows_used    = 2;
    p.rd_pct       = 60;
    p.wr_pct       = 30;
    phases.push_back(p);
    p                  = base_phase("r4-merged-b2b", 2, 1);
    p.throttle_pct     = 0;
    p.banks_used       = 16;
    p.rows_used        = 1;
    p.rd_pct           = 80;
    p.wr_pct           = 20;
    p.min_back_to_back = 100;
    phases.push_back(p);
    p                  = base_phase("r4-throttled", 2, 0);
    p.throttle_pct     = 40;
    p.layers_used      = 2;
    p.banks_used       = 2;
    p.rows_used        = 2;
    p.rd_pct           = 70;
    p.wr_pct           = 40;
    phases.push_back(p);
    p              = base_phase("r4-merged-ccd2", 2, 1);
    p.throttle_pct = 0;
    p.banks_used   = 16;
    p.rows_used    = 1;
    p.rd_pct       = 80;
    p.t_ccd_s      = 2;
    phases.push_back(p);

    // R9: saturating writes, sparse reads
    p                  = base_phase("r9-write-stream", 2, 0);
    p.kind             = PHASE_R9;
    p.throttle_pct     = 0;
    p.rd_pct           = 1;
    p.wr_pct           = 100;
    p.fill_pct         = 0;
    p.wait_pct         = 0;
    p.qos_pct          = 0;
    p.rows_used        = 1;
    p.banks_used       = 16;
    p.age_cap          = 300;
    p.wr_high          = 4;
    p.wr_low           = 2;
    p.refresh_permille = 0;
    p.cycles           = 20000;
    phases.push_back(p);
    p.name   = "r9-merged";
    p.merged = 1;
    phases.push_back(p);

    // Write marks in every order, and a high mark above the queue depth
    p              = base_phase("marks-equal", 2, 0);
    p.throttle_pct = 0;
    p.layers_used  = 2;
    p.banks_used   = 2;
    p.rows_used    = 2;
    p.rd_pct       = 40;
    p.wr_pct       = 40;
    p.wr_high      = 9;
    p.wr_low       = 9;
    p.wr_max       = 9;
    p.starve_limit = 3000;
    phases.push_back(p);
    p.name    = "marks-inverted";
    p.wr_high = 6;
    p.wr_low  = 20;
    p.wr_max  = 14;
    phases.push_back(p);
    p.name    = "marks-above-depth";
    p.wr_max  = 0;
    p.rd_pct  = 30;
    p.wr_pct  = 70;
    p.wr_high = WR_ENTRIES + 30;
    p.wr_low  = WR_ENTRIES / 2;
    phases.push_back(p);

    // Idle fast path
    p                  = base_phase("idle-indep4", 2, 0);
    p.kind             = PHASE_IDLE;
    p.page_idle        = 255;
    p.refresh_permille = 0;
    p.throttle_pct     = 0;
    p.cycles           = 3000;
    phases.push_back(p);
    p.name        = "idle-indep8";
    p.layers_log2 = 3;
    phases.push_back(p);
    p.name = "idle-merged4";
    p.layers_log2 = 2;
    p.merged = 1;
    phases.push_back(p);
    p.name        = "idle-merged8";
    p.layers_log2 = 3;
    phases.push_back(p);

    // Idle reads while refreshes close and refresh their banks, per bank and across the merged rank
    p                  = base_phase("idle-refresh-indep4", 2, 0);
    p.kind             = PHASE_IDLE;
    p.page_idle        = 255;
    p.refresh_permille = 30;
    p.throttle_pct     = 0;
    p.cycles           = 4000;
    phases.push_back(p);
    p.name             = "idle-refresh-merged4";
    p.merged           = 1;
    p.all_bank         = 1;
    p.refresh_permille = 10;
    phases.push_back(p);

    // R19: idle reads presented around the cycle their bank's idle timer expires
    p                  = base_phase("idle-close-r19", 2, 0);
    p.kind             = PHASE_IDLE;
    p.page_idle        = 19;
    p.probe_wait       = 4;
    p.refresh_permille = 0;
    p.throttle_pct     = 0;
    p.cycles           = 6000;
    p.min_r19          = 1;
    phases.push_back(p);

    // R22: a hot row with misses to its bank, against HIT_LIMIT
    p              = base_phase("hit-limit", 2, 0);
    p.throttle_pct = 0;
    p.layers_used  = 1;
    p.banks_used   = 2;
    p.rows_used    = 3;
    p.rd_pct       = 12;
    p.wr_pct       = 0;
    p.fill_pct     = 0;
    p.qos_pct      = 30;
    p.hit_limit    = 2;
    p.min_stale    = 1;
    phases.push_back(p);

    // A hot row with misses to its bank: only the hits younger than a waiting miss count toward the limit
    p              = base_phase("limit-age", 2, 0);
    p.kind         = PHASE_LIMIT;
    p.throttle_pct = 0;
    p.layers_used  = 1;
    p.banks_used   = 1;
    p.rows_used    = 4;
    p.rd_pct       = 30;
    p.wr_pct       = 0;
    p.fill_pct     = 0;
    p.qos_pct      = 50;
    p.hit_limit    = 2;
    p.age_cap      = 150;
    phases.push_back(p);
    p.name   = "limit-age-merged";
    p.merged = 1;
    phases.push_back(p);

    // Both directions past the cap with piles on two banks, so the owed hold runs out
    p              = base_phase("owed-hold", 2, 0);
    p.kind         = PHASE_OWED;
    p.throttle_pct = 0;
    p.layers_used  = 1;
    p.banks_used   = 2;
    p.rows_used    = 3;
    p.rd_pct       = 60;
    p.wr_pct       = 60;
    p.fill_pct     = 0;
    p.qos_pct      = 30;
    p.age_cap      = 60;
    p.starve_limit = 10000;
    phases.push_back(p);

    // Policy bits one cycle older than the pick: back-to-back commands to one merged bank
    p                  = base_phase("stale-policy", 2, 1);
    p.throttle_pct     = 0;
    p.banks_used       = 2;
    p.rows_used        = 2;
    p.rd_pct           = 80;
    p.wr_pct           = 30;
    p.t_ccd_l          = 1;
    p.hit_limit        = 2;
    p.min_stale        = 50;
    p.min_back_to_back = 50;
    phases.push_back(p);

    // Forced refreshes that serve nothing first and hold the bank after the pointer
    p                  = base_phase("refresh-hold", 2, 0);
    p.layers_used      = 2;
    p.banks_used       = 16;
    p.refresh_permille = 30;
    p.forced_after     = 10;
    p.serve_pct        = 0;
    p.hold_pct         = 100;
    p.min_hold         = 100;
    phases.push_back(p);

    // Quiesce and maintenance ports under traffic
    p = base_phase("quiesce", 2, 0);
    p.kind = PHASE_QUIESCE;
    p.cycles = 6000;
    phases.push_back(p);

    // Run one phase by name, or every phase of one part so that parts can run side by side
    if (!$value$plusargs("phase=%s", only)) begin
      only = "";
    end
    if (!$value$plusargs("parts=%d", parts) || parts < 1) begin
      parts = 1;
    end
    if (!$value$plusargs("part=%d", part) || part < 0 || part >= parts) begin
      part = 0;
    end
    if (parts > 1) begin
      $display("tb_scheduler: part %0d of %0d, every %0d-th phase", part, parts, parts);
    end
    foreach (phases[n]) begin
      if ((only == "" || only == phases[n].name) && (n % parts == part)) begin
        run_phase(phases[n]);
      end
    end

    $display("%0d cycles, %0d cycle-by-cycle reference checks", total_cycles, checks_passed);
    $display("TEST PASSED");
    $finish;
  end

endmodule

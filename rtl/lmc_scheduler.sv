// Loimaa-MC command scheduler

module lmc_scheduler
  import lmc_pkg::*;
  import lmc_sched_pkg::*;
#(
    parameter int unsigned RD_ENTRIES = LMC_RD_ENTRIES,
    parameter int unsigned WR_ENTRIES = LMC_WR_ENTRIES,
    localparam int unsigned RD_IDX_W = (RD_ENTRIES > 1) ? $clog2(RD_ENTRIES) : 1
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  lmc_cfg_t                                            cfg,
    input  lmc_sched_ent_t [    RD_ENTRIES-1:0]                 queue_sched_rd_ent,
    input  lmc_sched_ent_t [    WR_ENTRIES-1:0]                 queue_sched_wr_ent,
    input  logic           [    RD_ENTRIES-1:0][RD_ENTRIES-1:0] queue_sched_rd_older,
    input  logic           [    WR_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_wr_older,
    input  logic           [    RD_ENTRIES-1:0][RD_ENTRIES-1:0] queue_sched_rd_same,
    input  logic           [    WR_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_wr_same,
    input  logic           [    RD_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_rw_same,
    input  logic           [               6:0]                 queue_sched_rd_count,
    input  logic           [               6:0]                 queue_sched_wr_count,
    input  logic           [      RD_IDX_W-1:0]                 queue_sched_rd_free,
    // verilator lint_off UNUSEDSIGNAL
    // The fast path reads only the kind and the DRAM address
    input  lmc_req_t                                            map_queue_req,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                map_queue_valid,
    input  logic                                                queue_map_rd_ready,
    input  logic           [    RD_ENTRIES-1:0]                 queue_sched_rd_due,
    input  logic           [    WR_ENTRIES-1:0]                 queue_sched_wr_due,
    output lmc_pick_t                                           sched_queue_pick,
    output logic           [    WR_ENTRIES-1:0]                 sched_queue_wr_closed,
    input  logic           [ LMC_BANKS_MAX-1:0]                 bank_sched_act_ok,
    input  logic           [ LMC_BANKS_MAX-1:0]                 bank_sched_pre_ok,
    input  logic           [ LMC_BANKS_MAX-1:0]                 bank_sched_rd_ok,
    input  logic           [ LMC_BANKS_MAX-1:0]                 bank_sched_wr_ok,
    input  logic           [ LMC_BANKS_MAX-1:0]                 bank_sched_refpb_ok,
    input  logic           [LMC_LAYERS_MAX-1:0]                 bank_sched_refab_ok,
    input  logic           [              15:0]                 bank_sched_chan_ok,
    input  logic           [ LMC_BANKS_MAX-1:0]                 bank_all_open,
    input  logic           [ LMC_BANKS_MAX-1:0][ LMC_ROW_W-1:0] bank_all_open_row,
    input  logic                                                bank_all_closed,
    input  logic           [LMC_LAYERS_MAX-1:0]                 slot_sched_rd_ok,
    input  logic           [LMC_LAYERS_MAX-1:0]                 slot_sched_wr_ok,
    input  lmc_ref_req_t   [LMC_LAYERS_MAX-1:0]                 ref_sched_req,
    input  lmc_row_cmd_t                                        pwr_sched_cmd,
    input  logic                                                pwr_sched_yield,
    output logic                                                sched_pwr_ready,
    input  logic                                                bank_sched_powerdown,
    input  logic                                                host_sched_wake,
    input  lmc_row_cmd_t                                        seq_sched_cmd,
    output logic                                                sched_seq_ready,
    input  lmc_row_cmd_t                                        init_sched_cmd,
    output logic                                                sched_init_ready,
    input  logic                                                seq_sched_quiesce,
    input  logic                                                init_sched_quiesce,
    input  logic                                                pwr_sched_quiesce,
    output logic                                                sched_all_quiesced,
    output logic                                                sched_pwr_idle,
    output lmc_cmd_issue_t                                      sched_all_cmd
);

  localparam int unsigned BANKS = LMC_BANKS_MAX;
  localparam int unsigned IDX_W = LMC_BANK_IDX_W;

  // Active configuration
  lmc_timing_t                      timing;
  logic                             merged;
  logic                             eight_layers;
  logic        [LMC_LAYERS_MAX-1:0] layer_active;

  assign timing = cfg.timing[cfg.timing_sel];

  // Register the organization and the column-rule scopes of the active timing set for stage 2. The boot fields
  // are static from INIT.START and the timing-set select changes only in self-refresh, so a copy one cycle late
  // never meets a command.
  typedef struct packed {
    logic                      merged;
    logic                      eight_layers;
    logic [LMC_LAYERS_MAX-1:0] layer_active;
    logic                      col_all;
    logic                      col_group;
  } sched_static_t;

  sched_static_t static_d;
  sched_static_t static_q;

  always_comb begin
    static_d.merged       = cfg.boot.merged;
    static_d.eight_layers = cfg.boot.layers_log2 == 2'd3;
    static_d.layer_active = lmc_layer_active(cfg.boot);
    static_d.col_all   = cfg.boot.merged && (timing.half_rate || (timing.t_ccd_s > 8'd1));
    static_d.col_group = cfg.boot.merged && (timing.t_ccd_l > 8'd1);
  end

  // The reset value lasts one cycle, in which nothing can be picked, because the readiness copies and the
  // stage-1 register reset to empty
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      static_q <= '0;
    end else begin
      static_q <= static_d;
    end
  end

  assign merged       = static_q.merged;
  assign eight_layers = static_q.eight_layers;
  assign layer_active = static_q.layer_active;

  // Carry the in-order setting beside the stage-1 register, so that stage 2 picks under the setting that stage 1
  // decided the bank policy with
  logic in_order_s0;
  logic in_order_q;

  assign in_order_s0 = cfg.sched.in_order;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_order_q <= 1'b0;
    end else begin
      in_order_q <= in_order_s0;
    end
  end

  // Issue register
  lmc_cmd_issue_t cmd_s1;
  lmc_cmd_issue_t cmd_d;
  logic           cmd_empty_s1;

  assign sched_all_cmd = cmd_s1;
  assign cmd_empty_s1  = !cmd_s1.row[0].valid && !cmd_s1.row[1].valid && !cmd_s1.col.valid;

  // Readiness as registered for the command picked now. Row commands that are not taken from an entry, and the
  // fast path, use these copies and the issue-register masks.
  logic [         BANKS-1:0] pre_ok_q;
  logic [         BANKS-1:0] rd_ok_q;
  logic [         BANKS-1:0] refpb_ok_q;
  logic [LMC_LAYERS_MAX-1:0] refab_ok_q;
  logic [              15:0] chan_ok_q;
  logic [LMC_LAYERS_MAX-1:0] slot_rd_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_ok_q     <= '0;
      rd_ok_q      <= '0;
      refpb_ok_q   <= '0;
      refab_ok_q   <= '0;
      chan_ok_q    <= '0;
      slot_rd_ok_q <= '0;
    end else begin
      pre_ok_q     <= bank_sched_pre_ok;
      rd_ok_q      <= bank_sched_rd_ok;
      refpb_ok_q   <= bank_sched_refpb_ok;
      refab_ok_q   <= bank_sched_refab_ok;
      chan_ok_q    <= bank_sched_chan_ok;
      slot_rd_ok_q <= slot_sched_rd_ok;
    end
  end

  // Quiesce and maintenance hold every entry at the final enable
  logic maint_pending_s0;
  logic quiesce_s0;
  logic entry_hold_s0;

  assign maint_pending_s0 = init_sched_cmd.valid || seq_sched_cmd.valid || pwr_sched_cmd.valid;
  assign quiesce_s0       = seq_sched_quiesce || init_sched_quiesce || pwr_sched_quiesce;
  assign entry_hold_s0    = quiesce_s0 || maint_pending_s0;

  // Banks whose open row the issue register changes
  logic [BANKS-1:0] act_block_s0;
  logic [BANKS-1:0] pre_block_s0;
  logic [BANKS-1:0] open_change_s0;

  always_comb begin
    open_change_s0 = '0;
    for (int b = 0; b < BANKS; b++) begin
      logic [IDX_W-1:0] bank_idx;
      bank_idx = IDX_W'(b);
      for (int p = 0; p < 2; p++) begin
        logic layer_hit;
        logic bank_hit;
        layer_hit = cmd_s1.row[p].all_layers || (cmd_s1.row[p].layer == bank_idx[IDX_W-1:LMC_BANK_W]);
        bank_hit  = layer_hit && (cmd_s1.row[p].bank == bank_idx[LMC_BANK_W-1:0]);
        if (cmd_s1.row[p].valid) begin
          unique case (cmd_s1.row[p].op)
            LMC_ROW_ACT, LMC_ROW_REFPB, LMC_ROW_PRE: open_change_s0[b] |= bank_hit;
            LMC_ROW_REFAB, LMC_ROW_PREA:             open_change_s0[b] |= layer_hit;
            default:                                 ;
          endcase
        end
      end
      if (cmd_s1.col.valid && cmd_s1.col.auto_pre &&
          (bank_idx == {merged ? 3'b000 : cmd_s1.col.layer, cmd_s1.col.bank})) begin
        open_change_s0[b] = 1'b1;
      end
    end
  end

  // Refresh
  lmc_ref_req_t [LMC_LAYERS_MAX-1:0] ref_live_s0;
  logic         [LMC_LAYERS_MAX-1:0] ref_serve_s0;
  logic         [LMC_LAYERS_MAX-1:0] ref_queued_s0;
  logic         [LMC_LAYERS_MAX-1:0] ref_due_s0;
  logic         [LMC_LAYERS_MAX-1:0] rd_ref_queued;
  logic         [LMC_LAYERS_MAX-1:0] rd_ref_due;
  logic         [LMC_LAYERS_MAX-1:0] wr_ref_queued;
  logic         [LMC_LAYERS_MAX-1:0] wr_ref_due;
  logic         [LMC_LAYERS_MAX-1:0] ref_close_now_s0;
  logic         [         BANKS-1:0] ref_close_next_s0;
  logic         [         BANKS-1:0] ref_block_s0;
  lmc_row_cmd_t [               1:0] forced_cmd_s0;
  lmc_row_cmd_t [               1:0] polite_cmd_s0;
  logic         [               1:0] forced_chan_s0;
  logic         [               1:0] polite_chan_s0;

  // Refresh commands in the issue register, per layer
  logic [LMC_LAYERS_MAX-1:0] ref_issued_s1;

  always_comb begin
    ref_issued_s1 = '0;
    for (int l = 0; l < LMC_LAYERS_MAX; l++) begin
      for (int p = 0; p < 2; p++) begin
        if (cmd_s1.row[p].valid && ((cmd_s1.row[p].op == LMC_ROW_REFPB) || (cmd_s1.row[p].op == LMC_ROW_REFAB)) &&
            (cmd_s1.row[p].all_layers || merged || (cmd_s1.row[p].layer == LMC_LAYER_W'(l)))) begin
          ref_issued_s1[l] = 1'b1;
        end
      end
    end
  end

  // Count the request in the address-map register as queued for its bank
  logic [LMC_LAYERS_MAX-1:0] ref_map_s0;
  logic [LMC_LAYERS_MAX-1:0] ref_forced_q;
  logic [LMC_LAYERS_MAX-1:0] ref_rise_s0;
  logic [LMC_LAYERS_MAX-1:0] ref_join_q;
  logic [LMC_LAYERS_MAX-1:0] rd_ref_joined;
  logic [LMC_LAYERS_MAX-1:0] wr_ref_joined;

  always_comb begin
    logic [LMC_LAYER_W-1:0] map_layer;
    logic [LMC_BANK_W-1:0]  map_bank;
    map_layer = merged ? '0 : map_queue_req.addr.layer;
    map_bank  = {map_queue_req.addr.bank_group, map_queue_req.addr.bank};
    for (int l = 0; l < LMC_LAYERS_MAX; l++) begin
      ref_map_s0[l]  = map_queue_valid && ref_live_s0[l].valid && (map_layer == LMC_LAYER_W'(l)) &&
                       (cfg.power.all_bank || (map_bank == ref_live_s0[l].bank));
      ref_rise_s0[l] = ref_live_s0[l].valid && ref_live_s0[l].forced && !ref_forced_q[l];
    end
  end

  // Let the request in flight when a refresh is forced join its snapshot once it is queued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_forced_q <= '0;
      ref_join_q   <= '0;
    end else begin
      for (int l = 0; l < LMC_LAYERS_MAX; l++) begin
        ref_forced_q[l] <= ref_live_s0[l].valid && ref_live_s0[l].forced;
        ref_join_q[l]   <= ref_live_s0[l].valid && ref_live_s0[l].forced &&
                           ((ref_rise_s0[l] && ref_map_s0[l]) ||
                            (ref_join_q[l] && !rd_ref_joined[l] && !wr_ref_joined[l]));
      end
    end
  end

  assign ref_queued_s0 = rd_ref_queued | wr_ref_queued | ref_map_s0;
  assign ref_due_s0    = rd_ref_due | wr_ref_due;

  lmc_sched_refresh u_refresh (
      .clk                (clk),
      .rst_n              (rst_n),
      .ref_sched_req      (ref_sched_req),
      .layer_active       (layer_active),
      .merged             (merged),
      .all_bank           (cfg.power.all_bank),
      .serve_limit        (cfg.power.all_bank ? timing.t_rfcab : timing.t_rfcpb),
      .ref_queued_s0      (ref_queued_s0),
      .ref_due_s0         (ref_due_s0),
      .quiesce_s0         (quiesce_s0),
      .maint_pending_s0   (maint_pending_s0),
      .cmd_empty_s1       (cmd_empty_s1),
      .ref_issued_s1      (ref_issued_s1),
      .bank_all_open      (bank_all_open),
      .bank_sched_pre_ok  (pre_ok_q),
      .bank_sched_refpb_ok(refpb_ok_q),
      .bank_sched_refab_ok(refab_ok_q),
      .chan_refab_ok      (chan_ok_q[LMC_ROW_REFAB]),
      .act_block_s0       (act_block_s0),
      .pre_block_s0       (pre_block_s0),
      .ref_live_s0        (ref_live_s0),
      .ref_serve_s0       (ref_serve_s0),
      .ref_close_now_s0   (ref_close_now_s0),
      .ref_close_next_s0  (ref_close_next_s0),
      .ref_block_s0       (ref_block_s0),
      .forced_cmd_s0      (forced_cmd_s0),
      .polite_cmd_s0      (polite_cmd_s0),
      .forced_chan_s0     (forced_chan_s0),
      .polite_chan_s0     (polite_chan_s0)
  );

  // Page timers
  logic [BANKS-1:0] idle_expired_s0;

  lmc_sched_page u_page (
      .clk                 (clk),
      .rst_n               (rst_n),
      .merged              (merged),
      .page_idle           (cfg.sched.page_idle),
      .bank_sched_powerdown(bank_sched_powerdown),
      .cmd_s1              (cmd_s1),
      .idle_expired_s0     (idle_expired_s0)
  );

  // Stage 1: candidacy per queue
  logic                             mode_write_s0;
  logic [    LMC_LAYERS_MAX-1:0]    slot_ok_c;
  logic [             BANKS-1:0]    col_ready_c;
  logic [RD_ENTRIES-1:0][IDX_W-1:0] rd_bank;
  logic [RD_ENTRIES-1:0]            rd_read_type;
  logic [RD_ENTRIES-1:0]            rd_write_type;
  logic [RD_ENTRIES-1:0]            rd_dir_valid;
  logic [RD_ENTRIES-1:0]            rd_hit;
  logic [RD_ENTRIES-1:0]            rd_conflict;
  logic [RD_ENTRIES-1:0]            rd_urgent;
  logic [RD_ENTRIES-1:0]            rd_qos;
  logic [RD_ENTRIES-1:0]            rd_odd;
  logic [RD_ENTRIES-1:0]            rd_row_need;
  logic [RD_ENTRIES-1:0]            rd_col_need_unused;
  logic [RD_ENTRIES-1:0]            rd_col_c;
  logic [RD_ENTRIES-1:0]            rd_blocked;
  logic [WR_ENTRIES-1:0][IDX_W-1:0] wr_bank;
  logic [WR_ENTRIES-1:0]            wr_read_type;
  logic [WR_ENTRIES-1:0]            wr_write_type;
  logic [WR_ENTRIES-1:0]            wr_dir_valid;
  logic [WR_ENTRIES-1:0]            wr_hit;
  logic [WR_ENTRIES-1:0]            wr_conflict;
  logic [WR_ENTRIES-1:0]            wr_urgent;
  logic [WR_ENTRIES-1:0]            wr_qos;
  logic [WR_ENTRIES-1:0]            wr_odd;
  logic [WR_ENTRIES-1:0]            wr_row_need;
  logic [WR_ENTRIES-1:0]            wr_col_need_unused;
  logic [WR_ENTRIES-1:0]            wr_col_c;
  logic [WR_ENTRIES-1:0]            wr_blocked;

  assign slot_ok_c = mode_write_s0 ? slot_sched_wr_ok : slot_sched_rd_ok;

  lmc_sched_cand #(
      .ENTRIES    (RD_ENTRIES),
      .WRITE_QUEUE(1'b0)
  ) u_rd_cand (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_sched_ent(queue_sched_rd_ent),
      .queue_sched_due(queue_sched_rd_due),
      .mode_write_s0  (mode_write_s0),
      .merged         (merged),
      .eight_layers   (eight_layers),
      .col_ready_s0   (col_ready_c),
      .slot_ok_s0     (slot_ok_c),
      .ref_live_s0    (ref_live_s0),
      .ref_all_bank   (cfg.power.all_bank),
      .ref_serve_s0   (ref_serve_s0),
      .ref_rise_s0    (ref_rise_s0),
      .ref_join_s0    (ref_join_q),
      .ref_block_s0   (ref_block_s0),
      .bank_s0        (rd_bank),
      .read_type_s0   (rd_read_type),
      .write_type_s0  (rd_write_type),
      .dir_valid_s0   (rd_dir_valid),
      .hit_s0         (rd_hit),
      .conflict_s0    (rd_conflict),
      .urgent_s0      (rd_urgent),
      .qos_s0         (rd_qos),
      .odd_port_s0    (rd_odd),
      .row_need_s0    (rd_row_need),
      .col_need_s0    (rd_col_need_unused),
      .col_cand_s0    (rd_col_c),
      .ref_blocked_s0 (rd_blocked),
      .ref_queued_s0  (rd_ref_queued),
      .ref_due_s0     (rd_ref_due),
      .ref_joined_s0  (rd_ref_joined)
  );

  lmc_sched_cand #(
      .ENTRIES    (WR_ENTRIES),
      .WRITE_QUEUE(1'b1)
  ) u_wr_cand (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_sched_ent(queue_sched_wr_ent),
      .queue_sched_due(queue_sched_wr_due),
      .mode_write_s0  (mode_write_s0),
      .merged         (merged),
      .eight_layers   (eight_layers),
      .col_ready_s0   (col_ready_c),
      .slot_ok_s0     (slot_ok_c),
      .ref_live_s0    (ref_live_s0),
      .ref_all_bank   (cfg.power.all_bank),
      .ref_serve_s0   (ref_serve_s0),
      .ref_rise_s0    (ref_rise_s0),
      .ref_join_s0    (ref_join_q),
      .ref_block_s0   (ref_block_s0),
      .bank_s0        (wr_bank),
      .read_type_s0   (wr_read_type),
      .write_type_s0  (wr_write_type),
      .dir_valid_s0   (wr_dir_valid),
      .hit_s0         (wr_hit),
      .conflict_s0    (wr_conflict),
      .urgent_s0      (wr_urgent),
      .qos_s0         (wr_qos),
      .odd_port_s0    (wr_odd),
      .row_need_s0    (wr_row_need),
      .col_need_s0    (wr_col_need_unused),
      .col_cand_s0    (wr_col_c),
      .ref_blocked_s0 (wr_blocked),
      .ref_queued_s0  (wr_ref_queued),
      .ref_due_s0     (wr_ref_due),
      .ref_joined_s0  (wr_ref_joined)
  );

  // Bank policy of each entry from its same-bank peers, for the pick of the next cycle. Requests past the cap form
  // one class served oldest first, whatever their QoS.
  logic              [RD_ENTRIES-1:0][1:0] rd_class;
  logic              [WR_ENTRIES-1:0][1:0] wr_class;
  lmc_sched_policy_t [RD_ENTRIES-1:0]      rd_policy;
  lmc_sched_policy_t [WR_ENTRIES-1:0]      wr_policy;
  logic              [     BANKS-1:0]      hit_any_s0;
  logic              [RD_ENTRIES-1:0]      rd_col_allowed;
  logic              [WR_ENTRIES-1:0]      wr_col_allowed;

  always_comb begin
    for (int i = 0; i < RD_ENTRIES; i++) begin
      rd_class[i] = {rd_urgent[i], rd_qos[i] && !rd_urgent[i]};
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      wr_class[i] = {wr_urgent[i], wr_qos[i] && !wr_urgent[i]};
    end
  end

  lmc_sched_policy #(
      .RD_ENTRIES(RD_ENTRIES),
      .WR_ENTRIES(WR_ENTRIES)
  ) u_policy (
      .clk            (clk),
      .rst_n          (rst_n),
      .merged         (merged),
      .in_order       (in_order_s0),
      .hit_limit      (cfg.sched.hit_limit),
      .cmd_s1         (cmd_s1),
      .bank_all_open  (bank_all_open),
      .queue_sched_rd_older(queue_sched_rd_older),
      .queue_sched_wr_older(queue_sched_wr_older),
      .queue_sched_rd_same(queue_sched_rd_same),
      .queue_sched_wr_same(queue_sched_wr_same),
      .queue_sched_rw_same(queue_sched_rw_same),
      .rd_bank_s0     (rd_bank),
      .rd_hit_s0      (rd_hit),
      .rd_conflict_s0 (rd_conflict),
      .rd_dir_valid_s0(rd_dir_valid),
      .rd_class_s0    (rd_class),
      .wr_bank_s0     (wr_bank),
      .wr_hit_s0      (wr_hit),
      .wr_conflict_s0 (wr_conflict),
      .wr_dir_valid_s0(wr_dir_valid),
      .wr_class_s0    (wr_class),
      .rd_policy_s0   (rd_policy),
      .wr_policy_s0   (wr_policy),
      .hit_any_s0     (hit_any_s0)
  );

  // Column candidates that the bank policy does not hold
  always_comb begin
    for (int i = 0; i < RD_ENTRIES; i++) begin
      rd_col_allowed[i] = rd_col_c[i] && !rd_policy[i].col_hold && !rd_policy[i].limit_hold;
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      wr_col_allowed[i] = wr_col_c[i] && !wr_policy[i].col_hold && !wr_policy[i].limit_hold;
    end
  end

  // Readiness for the cycle after next, from the look-ahead vectors, with the refresh holds
  logic [BANKS-1:0] act_ready_c;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic col_ok;
      col_ok = mode_write_s0 ? bank_sched_wr_ok[b] : bank_sched_rd_ok[b];
      act_ready_c[b] = bank_sched_act_ok[b] && !ref_close_next_s0[b];
      col_ready_c[b] = col_ok && !ref_close_next_s0[b];
    end
  end

  // Stage-1 register
  lmc_sched_stage_t [RD_ENTRIES-1:0] rd_stage_c;
  lmc_sched_stage_t [WR_ENTRIES-1:0] wr_stage_c;
  lmc_sched_stage_t [RD_ENTRIES-1:0] rd_stage_q;
  lmc_sched_stage_t [WR_ENTRIES-1:0] wr_stage_q;
  logic                              mode_write_q;
  logic                              stage_any_q;
  logic                              auto_pre_all;

  assign auto_pre_all = cfg.sched.page_idle == '0;

  always_comb begin
    for (int i = 0; i < RD_ENTRIES; i++) begin
      logic act;
      act                    = queue_sched_rd_ent[i].row_state == LMC_ROWST_CLOSED;
      rd_stage_c[i].row_cand = rd_row_need[i] && (act ? act_ready_c[rd_bank[i]] :
                                                         bank_sched_pre_ok[rd_bank[i]] && !rd_policy[i].pre_veto);
      rd_stage_c[i].col_cand = rd_col_allowed[i];
      rd_stage_c[i].head     = rd_dir_valid[i];
      rd_stage_c[i].act      = act;
      rd_stage_c[i].auto_pre = auto_pre_all || rd_policy[i].auto_pre;
      rd_stage_c[i].urgent   = rd_urgent[i];
      rd_stage_c[i].qos      = rd_class[i][0] && !rd_policy[i].limit_closed;
      rd_stage_c[i].odd      = rd_odd[i];
      rd_stage_c[i].fill     = 1'b0;
      rd_stage_c[i].bank     = rd_bank[i];
      rd_stage_c[i].row      = queue_sched_rd_ent[i].row;
      rd_stage_c[i].col      = queue_sched_rd_ent[i].col;
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      logic act;
      act                    = queue_sched_wr_ent[i].row_state == LMC_ROWST_CLOSED;
      wr_stage_c[i].row_cand = wr_row_need[i] && (act ? act_ready_c[wr_bank[i]] :
                                                         bank_sched_pre_ok[wr_bank[i]] && !wr_policy[i].pre_veto);
      wr_stage_c[i].col_cand = wr_col_allowed[i];
      wr_stage_c[i].head     = wr_dir_valid[i];
      wr_stage_c[i].act      = act;
      wr_stage_c[i].auto_pre = auto_pre_all || wr_policy[i].auto_pre;
      wr_stage_c[i].urgent   = wr_urgent[i];
      wr_stage_c[i].qos      = wr_class[i][0] && !wr_policy[i].limit_closed;
      wr_stage_c[i].odd      = wr_odd[i];
      wr_stage_c[i].fill     = queue_sched_wr_ent[i].fill;
      wr_stage_c[i].bank     = wr_bank[i];
      wr_stage_c[i].row      = queue_sched_wr_ent[i].row;
      wr_stage_c[i].col      = queue_sched_wr_ent[i].col;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_write_q <= 1'b0;
      rd_stage_q   <= '0;
      wr_stage_q   <= '0;
      stage_any_q  <= 1'b0;
    end else begin
      mode_write_q <= mode_write_s0;
      rd_stage_q   <= rd_stage_c;
      wr_stage_q   <= wr_stage_c;
      stage_any_q  <= (|rd_read_type) || (|wr_read_type) || (|wr_write_type);
    end
  end

  always_comb begin
    for (int i = 0; i < WR_ENTRIES; i++) begin
      sched_queue_wr_closed[i] = wr_stage_q[i].col_cand;
    end
  end

  // Idle fast path for a read in the address-map output register
  typedef struct packed {
    logic                    valid;
    logic [IDX_W-1:0]        bank;
    logic [LMC_COL_W-1:0]    col;
    logic [LMC_WR_IDX_W-1:0] entry;
  } fast_req_t;

  fast_req_t              fast_new_s0;
  fast_req_t              fast_q;
  fast_req_t              fast_s0;
  logic                   fast_is_read;
  logic                   fast_hit;
  logic                   fast_take_s0;
  logic                   fast_block;
  logic [LMC_LAYER_W-1:0] fast_new_layer;
  logic [LMC_LAYER_W-1:0] fast_new_slot;
  logic                   fast_new_ready;
  logic                   fast_new_target;
  logic                   fast_new_held;
  logic                   fast_retry_ready_q;
  logic                   fast_retry_target_q;
  logic                   fast_retry_held_q;
  logic                   fast_retry_ok;

  assign fast_is_read = lmc_req_is_read(map_queue_req.kind);

  // Register the open rows for the fast path, and drop every bank that the issue register changes meanwhile
  logic [BANKS-1:0]                fast_open_q;
  logic [BANKS-1:0][LMC_ROW_W-1:0] fast_open_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_open_q     <= '0;
      fast_open_row_q <= '0;
    end else begin
      fast_open_q     <= bank_all_open & ~open_change_s0;
      fast_open_row_q <= bank_all_open_row;
    end
  end

  always_comb begin
    fast_new_s0.bank  = lmc_bank_index(merged ? '0 : map_queue_req.addr.layer,
                                       {map_queue_req.addr.bank_group, map_queue_req.addr.bank});
    fast_new_s0.col   = map_queue_req.addr.col;
    fast_new_s0.entry = LMC_WR_IDX_W'(queue_sched_rd_free);
    fast_new_s0.valid = map_queue_valid && queue_map_rd_ready && fast_is_read && fast_open_q[fast_new_s0.bank] &&
                        (fast_open_row_q[fast_new_s0.bank] == map_queue_req.addr.row) &&
                        (queue_sched_rd_count == '0) && (queue_sched_wr_count == '0) && !stage_any_q &&
                        !fast_q.valid;
    fast_s0 = fast_q.valid ? fast_q : fast_new_s0;
    if (fast_q.valid) begin
      fast_s0.valid = queue_sched_rd_ent[fast_q.entry].valid;
    end
  end

  // Check a new request on readiness registered from the previous cycle, and keep it off the bank of a closing
  // refresh and off the bank held after it
  logic [LMC_LAYERS_MAX-1:0][LMC_BANK_W-1:0] ref_held_bank;

  always_comb begin
    for (int l = 0; l < LMC_LAYERS_MAX; l++) begin
      ref_held_bank[l] = lmc_ref_next_bank(ref_live_s0[l].bank);
    end
  end

  always_comb begin
    fast_new_layer  = fast_new_s0.bank[IDX_W-1:LMC_BANK_W];
    fast_new_slot   = merged ? LMC_LAYER_W'(eight_layers && fast_new_s0.col[0]) : fast_new_layer;
    fast_new_target = ref_live_s0[fast_new_layer].bank == fast_new_s0.bank[LMC_BANK_W-1:0];
    fast_new_held   = ref_held_bank[fast_new_layer] == fast_new_s0.bank[LMC_BANK_W-1:0];
    fast_new_ready  = rd_ok_q[fast_new_s0.bank] && slot_rd_ok_q[fast_new_slot] &&
                      !(ref_close_now_s0[fast_new_layer] &&
                        (cfg.power.all_bank || fast_new_target ||
                         (ref_live_s0[fast_new_layer].hold_next && fast_new_held)));
  end

  // Check a retry on what was looked up for it in the cycle before. A closing refresh keeps its bank, so the
  // registered bank matches hold whenever the close is still on.
  assign fast_retry_ok = queue_sched_rd_ent[fast_q.entry].valid && fast_retry_ready_q &&
                         !(ref_close_now_s0[fast_q.bank[IDX_W-1:LMC_BANK_W]] &&
                           (cfg.power.all_bank || fast_retry_target_q ||
                            (ref_live_s0[fast_q.bank[IDX_W-1:LMC_BANK_W]].hold_next && fast_retry_held_q)));

  assign fast_hit = (fast_q.valid ? fast_retry_ok : (fast_new_s0.valid && fast_new_ready)) && !entry_hold_s0 &&
                    !fast_block && !(cmd_s1.col.valid && cmd_s1.col.write);

  // Retry once from a register, after which stage 1 holds the entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_q              <= '0;
      fast_retry_ready_q  <= 1'b0;
      fast_retry_target_q <= 1'b0;
      fast_retry_held_q   <= 1'b0;
    end else begin
      fast_q              <= fast_new_s0;
      fast_q.valid        <= fast_new_s0.valid && !fast_take_s0;
      fast_retry_ready_q  <= bank_sched_rd_ok[fast_new_s0.bank] && slot_sched_rd_ok[fast_new_slot];
      fast_retry_target_q <= fast_new_target;
      fast_retry_held_q   <= fast_new_held;
    end
  end

  // Stage 2: masks against the issue register and the entry just issued
  logic [RD_ENTRIES-1:0]      rd_row_cand;
  logic [RD_ENTRIES-1:0]      rd_col_cand;
  logic [RD_ENTRIES-1:0]      rd_head;
  logic [WR_ENTRIES-1:0]      wr_row_cand;
  logic [WR_ENTRIES-1:0]      wr_col_cand;
  logic [WR_ENTRIES-1:0]      wr_head;
  logic [RD_ENTRIES-1:0][1:0] rd_class_q;
  logic [WR_ENTRIES-1:0][1:0] wr_class_q;
  logic [RD_ENTRIES-1:0]      rd_odd_q;
  logic [WR_ENTRIES-1:0]      wr_odd_q;

  lmc_sched_mask #(
      .RD_ENTRIES(RD_ENTRIES),
      .WR_ENTRIES(WR_ENTRIES)
  ) u_mask (
      .merged            (merged),
      .col_all_s1        (static_q.col_all),
      .col_group_s1      (static_q.col_group),
      .cmd_s1            (cmd_s1),
      .mode_write_s1     (mode_write_q),
      .mode_write_s0     (mode_write_s0),
      .queue_sched_rd_ent(queue_sched_rd_ent),
      .queue_sched_wr_ent(queue_sched_wr_ent),
      .rd_stage_s1       (rd_stage_q),
      .wr_stage_s1       (wr_stage_q),
      .fast_bank_s0      (fast_s0.bank),
      .act_block_s0      (act_block_s0),
      .pre_block_s0      (pre_block_s0),
      .rd_row_cand_s0    (rd_row_cand),
      .rd_col_cand_s0    (rd_col_cand),
      .rd_head_s0        (rd_head),
      .wr_row_cand_s0    (wr_row_cand),
      .wr_col_cand_s0    (wr_col_cand),
      .wr_head_s0        (wr_head),
      .fast_block_s0     (fast_block)
  );

  always_comb begin
    for (int i = 0; i < RD_ENTRIES; i++) begin
      rd_class_q[i] = {rd_stage_q[i].urgent, rd_stage_q[i].qos};
      rd_odd_q[i]   = rd_stage_q[i].odd;
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      wr_class_q[i] = {wr_stage_q[i].urgent, wr_stage_q[i].qos};
      wr_odd_q[i]   = wr_stage_q[i].odd;
    end
  end

  // Column pick, or the head of the current direction when in order
  logic             [RD_ENTRIES-1:0] col_rd_grant_s0;
  logic             [WR_ENTRIES-1:0] col_wr_grant_s0;
  logic                              col_rd_found;
  logic                              col_wr_found;
  logic             [           1:0] col_rd_class;
  logic             [           1:0] col_wr_class;

  lmc_sched_pick #(
      .ENTRIES(RD_ENTRIES)
  ) u_col_rd_pick (
      .cand_s0     (in_order_q ? rd_head : rd_col_cand),
      .class_s0    (rd_class_q),
      .older_s0    (queue_sched_rd_older),
      .class_enable(!in_order_q),
      .grant_s0    (col_rd_grant_s0),
      .found_s0    (col_rd_found),
      .class_top_s0(col_rd_class)
  );

  lmc_sched_pick #(
      .ENTRIES(WR_ENTRIES)
  ) u_col_wr_pick (
      .cand_s0     (in_order_q ? wr_head : wr_col_cand),
      .class_s0    (wr_class_q),
      .older_s0    (queue_sched_wr_older),
      .class_enable(!in_order_q),
      .grant_s0    (col_wr_grant_s0),
      .found_s0    (col_wr_found),
      .class_top_s0(col_wr_class)
  );

  // Take the write queue only when its class is higher, so reads win ties with fills
  logic                              col_take_wr;
  logic             [RD_ENTRIES-1:0] col_rd_sel;
  logic             [WR_ENTRIES-1:0] col_wr_sel;
  logic                              head_found;
  logic                              head_col_ready;
  logic                              head_row_ready;
  logic                              head_odd;
  lmc_sched_field_t                  head_field;
  logic                              head_fast;

  assign col_take_wr = col_wr_found && (!col_rd_found || (col_wr_class > col_rd_class));
  assign col_rd_sel  = col_take_wr ? '0 : col_rd_grant_s0;
  assign col_wr_sel  = col_take_wr ? col_wr_grant_s0 : '0;
  assign head_found  = col_rd_found || col_wr_found;

  // Find the oldest head of each queue beside the pick, so the in-order column enable does not wait for the grant
  logic [RD_ENTRIES-1:0] rd_head_first;
  logic [WR_ENTRIES-1:0] wr_head_first;

  always_comb begin
    for (int i = 0; i < RD_ENTRIES; i++) begin
      rd_head_first[i] = rd_head[i] && !(|(rd_head & queue_sched_rd_older[i]));
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      wr_head_first[i] = wr_head[i] && !(|(wr_head & queue_sched_wr_older[i]));
    end
  end

  // Select the registered fields of the grant
  always_comb begin
    head_col_ready = col_take_wr ? |(wr_head_first & wr_col_cand) : |(rd_head_first & rd_col_cand);
    head_row_ready = |(col_rd_sel & rd_row_cand) || |(col_wr_sel & wr_row_cand);
    head_odd       = |(col_rd_sel & rd_odd_q) || |(col_wr_sel & wr_odd_q);
    head_field     = '0;
    for (int i = 0; i < RD_ENTRIES; i++) begin
      if (col_rd_sel[i]) begin
        head_field.act |= rd_stage_q[i].act;
        head_field.auto_pre |= rd_stage_q[i].auto_pre;
        head_field.bank |= rd_stage_q[i].bank;
        head_field.row |= rd_stage_q[i].row;
        head_field.col |= rd_stage_q[i].col;
      end
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      if (col_wr_sel[i]) begin
        head_field.act |= wr_stage_q[i].act;
        head_field.auto_pre |= wr_stage_q[i].auto_pre;
        head_field.fill |= wr_stage_q[i].fill;
        head_field.bank |= wr_stage_q[i].bank;
        head_field.row |= wr_stage_q[i].row;
        head_field.col |= wr_stage_q[i].col;
      end
    end
  end

  // Offer the fast read only when stage 1 holds no column candidate. Power-down stops the column slot from its
  // registered flag, and the quiesce and maintenance holds stop it through entry_hold_s0.
  logic                              col_issue_s0;
  logic             [   IDX_W-1:0] col_bank_s0;
  logic             [LMC_COL_W-1:0] col_col_s0;

  assign head_fast    = fast_hit && !head_found;
  assign col_issue_s0 = (((in_order_q ? (head_found && head_col_ready) : head_found) && !entry_hold_s0) || head_fast) &&
                        !bank_sched_powerdown;
  assign fast_take_s0 = head_fast && col_issue_s0;
  assign col_bank_s0  = head_fast ? fast_s0.bank : head_field.bank;
  assign col_col_s0   = head_fast ? fast_s0.col : head_field.col;

  assign sched_queue_pick.valid = col_issue_s0;
  assign sched_queue_pick.fast  = head_fast && !fast_q.valid;
  assign sched_queue_pick.src   = head_fast ? LMC_SRC_READ :
                                  (col_take_wr && !head_field.fill) ? LMC_SRC_WRITE :
                                  col_take_wr ? LMC_SRC_FILL : LMC_SRC_READ;
  assign sched_queue_pick.entry = head_fast ? fast_s0.entry :
                                  col_take_wr ? LMC_WR_IDX_W'(lmc_onehot_index(LMC_SEARCH_W'(col_wr_grant_s0))) :
                                  LMC_WR_IDX_W'(lmc_onehot_index(LMC_SEARCH_W'(col_rd_grant_s0)));

  // Idle closes read the hits of the previous cycle's view, like every other policy bit
  logic [BANKS-1:0] hit_any_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_any_q <= '0;
    end else begin
      hit_any_q <= hit_any_s0;
    end
  end

  // Row ports
  lmc_row_cmd_t [1:0] row_issue_s0;

  lmc_sched_rows #(
      .RD_ENTRIES(RD_ENTRIES),
      .WR_ENTRIES(WR_ENTRIES)
  ) u_rows (
      .merged              (merged),
      .in_order            (in_order_q),
      .layer_active        (layer_active),
      .cmd_s1              (cmd_s1),
      .cmd_empty_s1        (cmd_empty_s1),
      .chan_ok_s1          (chan_ok_q),
      .pre_ok_s1           (pre_ok_q),
      .pre_block_s0        (pre_block_s0),
      .bank_all_open       (bank_all_open),
      .idle_expired_s0     (idle_expired_s0),
      .hit_any_s1          (hit_any_q),
      .init_sched_cmd      (init_sched_cmd),
      .seq_sched_cmd       (seq_sched_cmd),
      .pwr_sched_cmd       (pwr_sched_cmd),
      .pwr_sched_yield     (pwr_sched_yield),
      .bank_sched_powerdown(bank_sched_powerdown),
      .host_sched_wake     (host_sched_wake),
      .quiesce_s0          (quiesce_s0),
      .entry_hold_s0       (entry_hold_s0),
      .forced_cmd_s0       (forced_cmd_s0),
      .forced_chan_s0      (forced_chan_s0),
      .polite_cmd_s0       (polite_cmd_s0),
      .polite_chan_s0      (polite_chan_s0),
      .fast_valid_s0       (fast_s0.valid),
      .fast_bank_s0        (fast_s0.bank),
      .rd_row_cand_s0      (rd_row_cand),
      .wr_row_cand_s0      (wr_row_cand),
      .rd_class_s1         (rd_class_q),
      .wr_class_s1         (wr_class_q),
      .rd_odd_s1           (rd_odd_q),
      .wr_odd_s1           (wr_odd_q),
      .rd_stage_s1         (rd_stage_q),
      .wr_stage_s1         (wr_stage_q),
      .queue_sched_rd_older(queue_sched_rd_older),
      .queue_sched_wr_older(queue_sched_wr_older),
      .head_found_s0       (head_found),
      .head_row_ready_s0   (head_row_ready),
      .head_odd_s0         (head_odd),
      .head_field_s0       (head_field),
      .sched_init_ready    (sched_init_ready),
      .sched_seq_ready     (sched_seq_ready),
      .sched_pwr_ready     (sched_pwr_ready),
      .col_issue_s0        (col_issue_s0),
      .row_issue_s0        (row_issue_s0)
  );

  // Next issue register
  always_comb begin
    cmd_d.row             = row_issue_s0;
    cmd_d.col.valid       = col_issue_s0;
    cmd_d.col.write       = !head_fast && col_take_wr && !head_field.fill;
    cmd_d.col.auto_pre    = head_fast ? auto_pre_all : head_field.auto_pre;
    cmd_d.col.layer       = col_bank_s0[IDX_W-1:LMC_BANK_W];
    cmd_d.col.layer_group = merged && eight_layers && col_col_s0[0];
    cmd_d.col.bank        = col_bank_s0[LMC_BANK_W-1:0];
    cmd_d.col.col         = col_col_s0;
    cmd_d.col_src         = sched_queue_pick.src;
    cmd_d.col_entry       = sched_queue_pick.entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_s1 <= '0;
    end else begin
      cmd_s1 <= cmd_d;
    end
  end

  // Read and write mode
  lmc_sched_mode #(
      .RD_ENTRIES(RD_ENTRIES),
      .WR_ENTRIES(WR_ENTRIES)
  ) u_mode (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sched_cfg           (cfg.sched),
      .queue_sched_wr_count(queue_sched_wr_count),
      .rd_read_type_s0     (rd_read_type),
      .rd_urgent_s0        (rd_urgent),
      .wr_read_type_s0     (wr_read_type),
      .wr_write_type_s0    (wr_write_type),
      .wr_urgent_s0        (wr_urgent),
      .rd_blocked_s0       (rd_blocked),
      .wr_blocked_s0       (wr_blocked),
      .col_issue_s0        (col_issue_s0),
      .col_none_s0         (!(|rd_col_allowed) && !(|wr_col_allowed)),
      .col_rd_sel_s0       (col_rd_sel),
      .col_wr_sel_s0       (col_wr_sel),
      .mode_write_s0       (mode_write_s0)
  );

  // Bursts in flight and the idle report
  lmc_sched_status u_status (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .cmd_s1            (cmd_s1),
      .col_next_s0       (cmd_d.col.valid),
      .queue_busy_s0     ((|rd_read_type) || (|wr_read_type) || (|wr_write_type)),
      .quiesce_s0        (quiesce_s0),
      .bank_all_closed   (bank_all_closed),
      .cmd_empty_s1      (cmd_empty_s1),
      .sched_pwr_idle    (sched_pwr_idle),
      .sched_all_quiesced(sched_all_quiesced)
  );

endmodule

// Loimaa-MC command scheduler

module lmc_scheduler
  import lmc_pkg::*;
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
    output logic                                                sched_pwr_ready,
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

  typedef enum logic [2:0] {
    ROW_NONE,
    ROW_MAINT,
    ROW_PREA,
    ROW_REFRESH,
    ROW_ENTRY,
    ROW_IDLE
  } row_kind_e;

  // Active configuration
  lmc_timing_t                      timing;
  logic                             merged;
  logic                             eight_layers;
  logic        [LMC_LAYERS_MAX-1:0] layer_active;
  logic                             in_order;

  assign timing       = cfg.timing[cfg.timing_sel];
  assign merged       = cfg.boot.merged;
  assign eight_layers = cfg.boot.layers_log2 == 2'd3;
  assign in_order     = cfg.sched.in_order;

  always_comb begin
    for (int l = 0; l < LMC_LAYERS_MAX; l++) begin
      layer_active[l] = merged ? (l == 0) : (l < (1 << cfg.boot.layers_log2));
    end
  end

  // Issue register
  lmc_cmd_issue_t cmd_s1;
  lmc_cmd_issue_t cmd_d;
  logic           cmd_empty_s1;

  assign sched_all_cmd = cmd_s1;
  assign cmd_empty_s1  = !cmd_s1.row[0].valid && !cmd_s1.row[1].valid && !cmd_s1.col.valid;

  // Readiness as registered for the command picked now. Row commands that are not taken from an entry, and the
  // fast path, use these copies and the issue-register masks below.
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

  // Maintenance commands and quiesce
  lmc_row_cmd_t maint_cmd_s0;
  logic         maint_pending_s0;
  logic         maint_accept_s0;
  logic         quiesce_s0;
  logic         entry_hold_s0;
  logic         prea_go_s0;

  always_comb begin
    if (init_sched_cmd.valid) begin
      maint_cmd_s0 = init_sched_cmd;
    end else if (seq_sched_cmd.valid) begin
      maint_cmd_s0 = seq_sched_cmd;
    end else begin
      maint_cmd_s0 = pwr_sched_cmd;
    end
  end

  assign maint_pending_s0 = init_sched_cmd.valid || seq_sched_cmd.valid || pwr_sched_cmd.valid;
  assign maint_accept_s0 = maint_pending_s0 && cmd_empty_s1 && chan_ok_q[maint_cmd_s0.op];
  assign sched_init_ready = maint_accept_s0 && init_sched_cmd.valid;
  assign sched_seq_ready = maint_accept_s0 && !init_sched_cmd.valid && seq_sched_cmd.valid;
  assign sched_pwr_ready = maint_accept_s0 && !init_sched_cmd.valid && !seq_sched_cmd.valid;

  assign quiesce_s0 = seq_sched_quiesce || init_sched_quiesce || pwr_sched_quiesce;
  assign entry_hold_s0 = quiesce_s0 || maint_pending_s0;
  // Precharge all under quiesce even while a maintenance command waits, since that command may need closed banks
  assign prea_go_s0    = quiesce_s0 && cmd_empty_s1 && (|bank_all_open) && chan_ok_q[LMC_ROW_PREA];

  // Mask row commands that collide with the one in the issue register, which the registered copies do not count
  logic             mode_write_s0;
  logic             mode_change_s0;
  logic [BANKS-1:0] act_block_s0;
  logic [BANKS-1:0] pre_block_s0;

  always_comb begin
    act_block_s0 = '0;
    pre_block_s0 = '0;
    for (int b = 0; b < BANKS; b++) begin
      logic [IDX_W-1:0] bank_idx;
      logic             col_hit;
      bank_idx = IDX_W'(b);

      // Row ports
      for (int p = 0; p < 2; p++) begin
        logic layer_hit;
        logic bank_hit;
        layer_hit = cmd_s1.row[p].all_layers || (cmd_s1.row[p].layer == bank_idx[IDX_W-1:LMC_BANK_W]);
        bank_hit = layer_hit && (cmd_s1.row[p].bank == bank_idx[LMC_BANK_W-1:0]);
        if (cmd_s1.row[p].valid) begin
          unique case (cmd_s1.row[p].op)
            LMC_ROW_ACT, LMC_ROW_REFPB: begin
              act_block_s0[b] |= layer_hit;
              pre_block_s0[b] |= bank_hit;
            end
            LMC_ROW_PRE: begin
              act_block_s0[b] |= bank_hit;
              pre_block_s0[b] |= bank_hit;
            end
            LMC_ROW_REFAB: begin
              act_block_s0[b] |= layer_hit;
              pre_block_s0[b] |= layer_hit;
            end
            default: begin
              act_block_s0[b] = 1'b1;
              pre_block_s0[b] = 1'b1;
            end
          endcase
        end
      end

      // Column slot
      col_hit = bank_idx == {merged ? 3'b000 : cmd_s1.col.layer, cmd_s1.col.bank};
      if (cmd_s1.col.valid) begin
        act_block_s0[b] |= col_hit;
        pre_block_s0[b] |= col_hit;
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
  logic         [         BANKS-1:0] ref_close_s0;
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
      .ref_close_s0       (ref_close_s0),
      .forced_cmd_s0      (forced_cmd_s0),
      .polite_cmd_s0      (polite_cmd_s0),
      .forced_chan_s0     (forced_chan_s0),
      .polite_chan_s0     (polite_chan_s0)
  );

  // Page timers and bank holds
  logic [BANKS-1:0]            idle_expired_s0;
  logic [BANKS-1:0]            pre_hold_s0;
  logic [BANKS-1:0]            col_hold_s0;
  logic [      1:0]            idle_veto_s0;
  logic [      1:0][IDX_W-1:0] row_bank_s0;
  logic [      1:0]            pre_veto_s0;
  logic                        col_hold_set_s0;
  logic [IDX_W-1:0]            col_bank_s0;

  lmc_sched_page u_page (
      .clk              (clk),
      .rst_n            (rst_n),
      .merged           (merged),
      .page_idle        (cfg.sched.page_idle),
      .cmd_s1           (cmd_s1),
      .bank_all_open    (bank_all_open),
      .mode_change_s0   (mode_change_s0),
      .idle_veto_s0     (idle_veto_s0),
      .idle_veto_bank_s0(row_bank_s0),
      .pre_hold_set_s0  (pre_veto_s0),
      .pre_hold_bank_s0 (row_bank_s0),
      .col_hold_set_s0  (col_hold_set_s0),
      .col_hold_bank_s0 (col_bank_s0),
      .idle_expired_s0  (idle_expired_s0),
      .pre_hold_s0      (pre_hold_s0),
      .col_hold_s0      (col_hold_s0)
  );

  // Stage 1: per-bank readiness for the cycle after next, from the look-ahead vectors
  logic [         BANKS-1:0] act_ready_c;
  logic [         BANKS-1:0] pre_ready_c;
  logic [         BANKS-1:0] col_ready_c;
  logic [LMC_LAYERS_MAX-1:0] slot_ok_c;

  assign slot_ok_c = mode_write_s0 ? slot_sched_wr_ok : slot_sched_rd_ok;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic col_ok;
      col_ok = mode_write_s0 ? bank_sched_wr_ok[b] : bank_sched_rd_ok[b];
      act_ready_c[b] = !entry_hold_s0 && bank_sched_act_ok[b] && !ref_close_s0[b];
      pre_ready_c[b] = !entry_hold_s0 && bank_sched_pre_ok[b] && !pre_hold_s0[b];
      col_ready_c[b] = !entry_hold_s0 && col_ok && !col_hold_s0[b] && !ref_close_s0[b];
    end
  end

  // Candidacy per queue
  logic [RD_ENTRIES-1:0][IDX_W-1:0] rd_bank;
  logic [RD_ENTRIES-1:0]            rd_read_type;
  logic [RD_ENTRIES-1:0]            rd_write_type;
  logic [RD_ENTRIES-1:0]            rd_dir_valid;
  logic [RD_ENTRIES-1:0]            rd_hit;
  logic [RD_ENTRIES-1:0]            rd_conflict;
  logic [RD_ENTRIES-1:0]            rd_urgent;
  logic [RD_ENTRIES-1:0]            rd_qos;
  logic [RD_ENTRIES-1:0]            rd_odd_unused;
  logic [RD_ENTRIES-1:0]            rd_row_need;
  logic [RD_ENTRIES-1:0]            rd_col_need_unused;
  logic [RD_ENTRIES-1:0]            rd_col_c;
  logic [WR_ENTRIES-1:0][IDX_W-1:0] wr_bank;
  logic [WR_ENTRIES-1:0]            wr_read_type;
  logic [WR_ENTRIES-1:0]            wr_write_type;
  logic [WR_ENTRIES-1:0]            wr_dir_valid;
  logic [WR_ENTRIES-1:0]            wr_hit;
  logic [WR_ENTRIES-1:0]            wr_conflict;
  logic [WR_ENTRIES-1:0]            wr_urgent;
  logic [WR_ENTRIES-1:0]            wr_qos;
  logic [WR_ENTRIES-1:0]            wr_odd_unused;
  logic [WR_ENTRIES-1:0]            wr_row_need;
  logic [WR_ENTRIES-1:0]            wr_col_need_unused;
  logic [WR_ENTRIES-1:0]            wr_col_c;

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
      .bank_s0        (rd_bank),
      .read_type_s0   (rd_read_type),
      .write_type_s0  (rd_write_type),
      .dir_valid_s0   (rd_dir_valid),
      .hit_s0         (rd_hit),
      .conflict_s0    (rd_conflict),
      .urgent_s0      (rd_urgent),
      .qos_s0         (rd_qos),
      .odd_port_s0    (rd_odd_unused),
      .row_need_s0    (rd_row_need),
      .col_need_s0    (rd_col_need_unused),
      .col_cand_s0    (rd_col_c),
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
      .bank_s0        (wr_bank),
      .read_type_s0   (wr_read_type),
      .write_type_s0  (wr_write_type),
      .dir_valid_s0   (wr_dir_valid),
      .hit_s0         (wr_hit),
      .conflict_s0    (wr_conflict),
      .urgent_s0      (wr_urgent),
      .qos_s0         (wr_qos),
      .odd_port_s0    (wr_odd_unused),
      .row_need_s0    (wr_row_need),
      .col_need_s0    (wr_col_need_unused),
      .col_cand_s0    (wr_col_c),
      .ref_queued_s0  (wr_ref_queued),
      .ref_due_s0     (wr_ref_due),
      .ref_joined_s0  (wr_ref_joined)
  );

  // Look up row readiness for the command each entry needs next
  logic [RD_ENTRIES-1:0] rd_row_c;
  logic [RD_ENTRIES-1:0] rd_act_c;
  logic [WR_ENTRIES-1:0] wr_row_c;
  logic [WR_ENTRIES-1:0] wr_act_c;

  always_comb begin
    for (int i = 0; i < RD_ENTRIES; i++) begin
      rd_act_c[i] = queue_sched_rd_ent[i].row_state == LMC_ROWST_CLOSED;
      rd_row_c[i] = rd_row_need[i] && (rd_act_c[i] ? act_ready_c[rd_bank[i]] : pre_ready_c[rd_bank[i]]);
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      wr_act_c[i] = queue_sched_wr_ent[i].row_state == LMC_ROWST_CLOSED;
      wr_row_c[i] = wr_row_need[i] && (wr_act_c[i] ? act_ready_c[wr_bank[i]] : pre_ready_c[wr_bank[i]]);
    end
  end

  // Stage-1 register
  logic                             mode_write_q;
  logic [RD_ENTRIES-1:0]            rd_row_cand_q;
  logic [RD_ENTRIES-1:0]            rd_col_cand_q;
  logic [RD_ENTRIES-1:0]            rd_head_q;
  logic [RD_ENTRIES-1:0]            rd_act_q;
  logic [RD_ENTRIES-1:0]            rd_urgent_q;
  logic [RD_ENTRIES-1:0]            rd_qos_q;
  logic [RD_ENTRIES-1:0][IDX_W-1:0] rd_bank_q;
  logic [WR_ENTRIES-1:0]            wr_row_cand_q;
  logic [WR_ENTRIES-1:0]            wr_col_cand_q;
  logic [WR_ENTRIES-1:0]            wr_head_q;
  logic [WR_ENTRIES-1:0]            wr_act_q;
  logic [WR_ENTRIES-1:0]            wr_urgent_q;
  logic [WR_ENTRIES-1:0]            wr_qos_q;
  logic [WR_ENTRIES-1:0][IDX_W-1:0] wr_bank_q;
  logic                             stage_any_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_write_q  <= 1'b0;
      rd_row_cand_q <= '0;
      rd_col_cand_q <= '0;
      rd_head_q     <= '0;
      rd_act_q      <= '0;
      rd_urgent_q   <= '0;
      rd_qos_q      <= '0;
      rd_bank_q     <= '0;
      wr_row_cand_q <= '0;
      wr_col_cand_q <= '0;
      wr_head_q     <= '0;
      wr_act_q      <= '0;
      wr_urgent_q   <= '0;
      wr_qos_q      <= '0;
      wr_bank_q     <= '0;
      stage_any_q   <= 1'b0;
    end else begin
      mode_write_q  <= mode_write_s0;
      rd_row_cand_q <= rd_row_c;
      rd_col_cand_q <= rd_col_c;
      rd_head_q     <= rd_dir_valid;
      rd_act_q      <= rd_act_c;
      rd_urgent_q   <= rd_urgent;
      rd_qos_q      <= rd_qos;
      rd_bank_q     <= rd_bank;
      wr_row_cand_q <= wr_row_c;
      wr_col_cand_q <= wr_col_c;
      wr_head_q     <= wr_dir_valid;
      wr_act_q      <= wr_act_c;
      wr_urgent_q   <= wr_urgent;
      wr_qos_q      <= wr_qos;
      wr_bank_q     <= wr_bank;
      stage_any_q   <= (|rd_read_type) || (|wr_read_type) || (|wr_write_type);
    end
  end

  assign sched_queue_wr_closed = wr_col_cand_q;

  // Stage 2: scopes in which the issued command starts a rule
  logic [1:0]            cmd_row_live;
  logic [1:0]            cmd_row_act;
  logic [1:0]            cmd_row_refab;
  logic [1:0][IDX_W-1:0] cmd_row_bank;
  logic [IDX_W-1:0]      cmd_col_bank;
  logic                  cmd_chan;
  logic                  cmd_col_all;
  logic                  cmd_col_group;

  always_comb begin
    cmd_chan = 1'b0;
    for (int p = 0; p < 2; p++) begin
      cmd_row_live[p]  = 1'b0;
      cmd_row_act[p]   = 1'b0;
      cmd_row_refab[p] = 1'b0;
      cmd_row_bank[p]  = {merged ? 3'b000 : cmd_s1.row[p].layer, cmd_s1.row[p].bank};
      if (cmd_s1.row[p].valid) begin
        unique case (cmd_s1.row[p].op)
          LMC_ROW_ACT, LMC_ROW_REFPB: begin
            cmd_row_live[p] = 1'b1;
            cmd_row_act[p]  = 1'b1;
          end
          LMC_ROW_PRE: cmd_row_live[p] = 1'b1;
          LMC_ROW_REFAB: begin
            cmd_row_refab[p] = !cmd_s1.row[p].all_layers;
            cmd_chan |= cmd_s1.row[p].all_layers;
          end
          default: cmd_chan = 1'b1;
        endcase
      end
    end
    cmd_col_bank  = {merged ? 3'b000 : cmd_s1.col.layer, cmd_s1.col.bank};
    cmd_col_all   = cmd_s1.col.valid &&
                    ((cmd_s1.col.write != mode_write_q) || (merged && (timing.half_rate || (timing.t_ccd_s > 8'd1))));
    cmd_col_group = cmd_s1.col.valid && merged && (timing.t_ccd_l > 8'd1);
  end

  // Mask one entry against the issue register
  function automatic logic [1:0] issue_mask(input logic [IDX_W-1:0] bank, input logic act);
    logic row_block;
    logic col_block;
    row_block = cmd_chan;
    col_block = cmd_chan;
    for (int p = 0; p < 2; p++) begin
      logic same_layer;
      same_layer = cmd_row_bank[p][IDX_W-1:LMC_BANK_W] == bank[IDX_W-1:LMC_BANK_W];
      if ((cmd_row_live[p] && (cmd_row_bank[p] == bank)) || (cmd_row_refab[p] && same_layer)) begin
        row_block = 1'b1;
        col_block = 1'b1;
      end
      if (cmd_row_act[p] && act && same_layer) begin
        row_block = 1'b1;
      end
    end
    if (cmd_s1.col.valid) begin
      if (cmd_col_bank == bank) begin
        row_block = 1'b1;
        col_block |= cmd_s1.col.auto_pre;
      end
      col_block |= cmd_col_all;
      col_block |= cmd_col_group &&
                   (bank[LMC_BANK_W-1:LMC_BA_W] == cmd_s1.col.bank[LMC_BANK_W-1:LMC_BA_W]);
      col_block |= !merged && (bank[IDX_W-1:LMC_BANK_W] == cmd_s1.col.layer);
    end
    return {row_block, col_block};
  endfunction

  // Drop masked, issued, held and departed entries from the stage-1 candidates
  logic [RD_ENTRIES-1:0] rd_row_cand;
  logic [RD_ENTRIES-1:0] rd_col_cand;
  logic [RD_ENTRIES-1:0] rd_head;
  logic [RD_ENTRIES-1:0] rd_odd;
  logic [WR_ENTRIES-1:0] wr_row_cand;
  logic [WR_ENTRIES-1:0] wr_col_cand;
  logic [WR_ENTRIES-1:0] wr_head;
  logic [WR_ENTRIES-1:0] wr_odd;
  logic                  col_mode_same;

  assign col_mode_same = mode_write_q == mode_write_s0;

  always_comb begin
    for (int i = 0; i < RD_ENTRIES; i++) begin
      logic [1:0] block;
      logic       live;
      block          = issue_mask(rd_bank_q[i], rd_act_q[i]);
      live           = queue_sched_rd_ent[i].valid && !entry_hold_s0 &&
                       !(cmd_s1.col.valid && (cmd_s1.col_src == LMC_SRC_READ) && (cmd_s1.col_entry == LMC_WR_IDX_W'(i)));
      rd_row_cand[i] = rd_row_cand_q[i] && live && !block[1];
      rd_col_cand[i] = rd_col_cand_q[i] && live && !block[0] && col_mode_same;
      rd_head[i]     = rd_head_q[i] && live && col_mode_same;
      rd_odd[i]      = !merged && rd_bank_q[i][LMC_BANK_W];
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      logic [1:0] block;
      logic       live;
      block          = issue_mask(wr_bank_q[i], wr_act_q[i]);
      live           = queue_sched_wr_ent[i].valid && !entry_hold_s0 &&
                       !(cmd_s1.col.valid && (cmd_s1.col_src != LMC_SRC_READ) && (cmd_s1.col_entry == LMC_WR_IDX_W'(i)));
      wr_row_cand[i] = wr_row_cand_q[i] && live && !block[1];
      wr_col_cand[i] = wr_col_cand_q[i] && live && !block[0] && col_mode_same;
      wr_head[i]     = wr_head_q[i] && live && col_mode_same;
      wr_odd[i]      = !merged && wr_bank_q[i][LMC_BANK_W];
    end
  end

  // Idle fast path for a read in the address-map output register
  typedef struct packed {
    logic                    valid;
    logic [IDX_W-1:0]        bank;
    logic [LMC_COL_W-1:0]    col;
    logic [LMC_WR_IDX_W-1:0] entry;
  } fast_req_t;

  fast_req_t        fast_new_s0;
  fast_req_t        fast_q;
  fast_req_t        fast_s0;
  logic             fast_is_read;
  logic             fast_hit;
  logic             fast_ready;
  logic             fast_take_s0;
  // verilator lint_off UNUSEDSIGNAL
  // The fast path issues no row command
  logic [1:0]             fast_block;
  // verilator lint_on UNUSEDSIGNAL
  logic [LMC_LAYER_W-1:0] fast_slot;

  assign fast_is_read = (map_queue_req.kind == LMC_REQ_HOST_RD) || (map_queue_req.kind == LMC_REQ_SCRUB_RD) ||
                        (map_queue_req.kind == LMC_REQ_COPY_RD);

  always_comb begin
    fast_new_s0.bank  = lmc_bank_index(merged ? '0 : map_queue_req.addr.layer,
                                       {map_queue_req.addr.bank_group, map_queue_req.addr.bank});
    fast_new_s0.col   = map_queue_req.addr.col;
    fast_new_s0.entry = LMC_WR_IDX_W'(queue_sched_rd_free);
    fast_new_s0.valid = map_queue_valid && queue_map_rd_ready && fast_is_read &&
                        bank_all_open[fast_new_s0.bank] &&
                        (bank_all_open_row[fast_new_s0.bank] == map_queue_req.addr.row) &&
                        (queue_sched_rd_count == '0) && (queue_sched_wr_count == '0) && !stage_any_q &&
                        !fast_q.valid;
    fast_s0 = fast_q.valid ? fast_q : fast_new_s0;
    if (fast_q.valid) begin
      fast_s0.valid = queue_sched_rd_ent[fast_q.entry].valid;
    end
  end

  // Check the fast request on readiness registered from the previous cycle
  always_comb begin
    fast_slot  = merged ? LMC_LAYER_W'(eight_layers && fast_s0.col[0]) : fast_s0.bank[IDX_W-1:LMC_BANK_W];
    fast_block = issue_mask(fast_s0.bank, 1'b0);
    fast_ready = !entry_hold_s0 && rd_ok_q[fast_s0.bank] && slot_rd_ok_q[fast_slot] &&
                 !col_hold_s0[fast_s0.bank] && !ref_close_s0[fast_s0.bank] && !fast_block[0] &&
                 !(cmd_s1.col.valid && cmd_s1.col.write);
    fast_hit   = fast_s0.valid && fast_ready;
  end

  // Retry once from a register, after which stage 1 holds the entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_q <= '0;
    end else begin
      fast_q       <= fast_new_s0;
      fast_q.valid <= fast_new_s0.valid && !fast_take_s0;
    end
  end

  // Column pick, or the head of the current direction when in order
  logic [RD_ENTRIES-1:0] col_rd_grant_s0;
  logic [WR_ENTRIES-1:0] col_wr_grant_s0;
  logic                  col_rd_found;
  logic                  col_wr_found;
  logic [           1:0] col_rd_rank;
  logic [           1:0] col_wr_rank;

  lmc_sched_pick #(
      .ENTRIES(RD_ENTRIES)
  ) u_col_rd_pick (
      .cand_s0    (in_order ? rd_head : rd_col_cand),
      .urgent_s0  (rd_urgent_q),
      .qos_s0     (rd_qos_q),
      .older_s0   (queue_sched_rd_older),
      .rank_enable(!in_order),
      .grant_s0   (col_rd_grant_s0),
      .found_s0   (col_rd_found),
      .rank_s0    (col_rd_rank)
  );

  lmc_sched_pick #(
      .ENTRIES(WR_ENTRIES)
  ) u_col_wr_pick (
      .cand_s0    (in_order ? wr_head : wr_col_cand),
      .urgent_s0  (wr_urgent_q),
      .qos_s0     (wr_qos_q),
      .older_s0   (queue_sched_wr_older),
      .rank_enable(!in_order),
      .grant_s0   (col_wr_grant_s0),
      .found_s0   (col_wr_found),
      .rank_s0    (col_wr_rank)
  );

  // Take the write queue only when it ranks higher, so reads win ties with fills
  logic                              col_take_wr;
  logic           [  RD_ENTRIES-1:0] col_rd_sel;
  logic           [  WR_ENTRIES-1:0] col_wr_sel;
  logic                              head_found;
  logic                              head_col_ready;
  logic                              head_row_ready;
  logic                              head_odd;
  logic                              head_urgent;
  logic                              head_qos;
  logic                              head_fill;
  logic                              head_act;
  logic           [   LMC_ROW_W-1:0] head_row;
  logic           [   LMC_COL_W-1:0] head_col;
  logic           [LMC_WR_IDX_W-1:0] head_index;
  logic                              head_fast;

  assign col_take_wr = col_wr_found && (!col_rd_found || (col_wr_rank > col_rd_rank));
  assign col_rd_sel  = col_take_wr ? '0 : col_rd_grant_s0;
  assign col_wr_sel  = col_take_wr ? col_wr_grant_s0 : '0;
  assign head_found  = col_rd_found || col_wr_found;

  always_comb begin
    head_col_ready = |(col_rd_sel & rd_col_cand) || |(col_wr_sel & wr_col_cand);
    head_row_ready = |(col_rd_sel & rd_row_cand) || |(col_wr_sel & wr_row_cand);
    head_odd       = |(col_rd_sel & rd_odd) || |(col_wr_sel & wr_odd);
    head_urgent    = |(col_rd_sel & rd_urgent_q) || |(col_wr_sel & wr_urgent_q);
    head_qos       = |(col_rd_sel & rd_qos_q) || |(col_wr_sel & wr_qos_q);
    head_act       = |(col_rd_sel & rd_act_q) || |(col_wr_sel & wr_act_q);
    col_bank_s0    = '0;
    head_row       = '0;
    head_col       = '0;
    head_fill      = 1'b0;
    head_index     = '0;
    for (int i = 0; i < RD_ENTRIES; i++) begin
      if (col_rd_sel[i]) begin
        col_bank_s0 |= rd_bank_q[i];
        head_row |= queue_sched_rd_ent[i].row;
        head_col |= queue_sched_rd_ent[i].col;
        head_index |= LMC_WR_IDX_W'(i);
      end
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      if (col_wr_sel[i]) begin
        col_bank_s0 |= wr_bank_q[i];
        head_row |= queue_sched_wr_ent[i].row;
        head_col |= queue_sched_wr_ent[i].col;
        head_fill |= queue_sched_wr_ent[i].fill;
        head_index |= LMC_WR_IDX_W'(i);
      end
    end

    // Stage 1 holds nothing when the fast path offers its read
    head_fast = 1'b0;
    if (fast_hit && !head_found) begin
      head_fast   = 1'b1;
      col_bank_s0 = fast_s0.bank;
      head_col    = fast_s0.col;
      head_index  = fast_s0.entry;
    end
  end

  // Row picks per port
  logic [1:0][RD_ENTRIES-1:0] row_rd_grant_s0;
  logic [1:0][WR_ENTRIES-1:0] row_wr_grant_s0;
  logic [1:0]                 row_rd_found;
  logic [1:0]                 row_wr_found;
  logic [1:0][           1:0] row_rd_rank;
  logic [1:0][           1:0] row_wr_rank;

  for (genvar p = 0; p < 2; p++) begin : g_row_pick
    lmc_sched_pick #(
        .ENTRIES(RD_ENTRIES)
    ) u_row_rd_pick (
        .cand_s0    (in_order ? '0 : (rd_row_cand & (p == 1 ? rd_odd : ~rd_odd))),
        .urgent_s0  (rd_urgent_q),
        .qos_s0     (rd_qos_q),
        .older_s0   (queue_sched_rd_older),
        .rank_enable(1'b1),
        .grant_s0   (row_rd_grant_s0[p]),
        .found_s0   (row_rd_found[p]),
        .rank_s0    (row_rd_rank[p])
    );

    lmc_sched_pick #(
        .ENTRIES(WR_ENTRIES)
    ) u_row_wr_pick (
        .cand_s0    (in_order ? '0 : (wr_row_cand & (p == 1 ? wr_odd : ~wr_odd))),
        .urgent_s0  (wr_urgent_q),
        .qos_s0     (wr_qos_q),
        .older_s0   (queue_sched_wr_older),
        .rank_enable(1'b1),
        .grant_s0   (row_wr_grant_s0[p]),
        .found_s0   (row_wr_found[p]),
        .rank_s0    (row_wr_rank[p])
    );
  end

  // Entry row command per port
  lmc_row_cmd_t [1:0] entry_cmd_s0;
  logic [1:0][1:0]    entry_rank_s0;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic                           take_wr;
      logic           [    IDX_W-1:0] bank_idx;
      logic           [LMC_ROW_W-1:0] row;
      logic                           act;

      take_wr  = row_wr_found[p] && (!row_rd_found[p] || (row_wr_rank[p] > row_rd_rank[p]));
      bank_idx = '0;
      row      = '0;
      act      = 1'b0;
      for (int i = 0; i < RD_ENTRIES; i++) begin
        if (row_rd_grant_s0[p][i] && !take_wr) begin
          bank_idx |= rd_bank_q[i];
          row |= queue_sched_rd_ent[i].row;
          act |= rd_act_q[i];
        end
      end
      for (int i = 0; i < WR_ENTRIES; i++) begin
        if (row_wr_grant_s0[p][i] && take_wr) begin
          bank_idx |= wr_bank_q[i];
          row |= queue_sched_wr_ent[i].row;
          act |= wr_act_q[i];
        end
      end
      entry_rank_s0[p] = take_wr ? row_wr_rank[p] : row_rd_rank[p];

      // In order, the head alone may issue a row command
      if (in_order) begin
        entry_cmd_s0[p].valid = head_found && head_row_ready && (head_odd == (p == 1));
        bank_idx              = col_bank_s0;
        row                   = head_row;
        act                   = head_act;
        entry_rank_s0[p]      = {head_urgent, head_qos};
      end else begin
        entry_cmd_s0[p].valid = row_rd_found[p] || row_wr_found[p];
      end

      entry_cmd_s0[p].op         = act ? LMC_ROW_ACT : LMC_ROW_PRE;
      entry_cmd_s0[p].all_layers = merged;
      entry_cmd_s0[p].layer      = bank_idx[IDX_W-1:LMC_BANK_W];
      entry_cmd_s0[p].bank       = bank_idx[LMC_BANK_W-1:0];
      entry_cmd_s0[p].row        = act ? row : '0;
      entry_cmd_s0[p].mr_addr    = '0;
      entry_cmd_s0[p].mr_data    = '0;
    end
  end

  // Idle-page precharge per port
  lmc_row_cmd_t [1:0] idle_cmd_s0;

  always_comb begin
    idle_cmd_s0 = '0;
    for (int p = 0; p < 2; p++) begin
      idle_cmd_s0[p].op         = LMC_ROW_PRE;
      idle_cmd_s0[p].all_layers = merged;
    end
    for (int b = BANKS - 1; b >= 0; b--) begin
      logic [IDX_W-1:0] bank_idx;
      logic             port;
      bank_idx = IDX_W'(b);
      port     = !merged && bank_idx[LMC_BANK_W];
      if (!entry_hold_s0 && bank_all_open[b] && idle_expired_s0[b] && pre_ok_q[b] &&
          !pre_block_s0[b] && layer_active[bank_idx[IDX_W-1:LMC_BANK_W]]) begin
        idle_cmd_s0[port].valid = 1'b1;
        idle_cmd_s0[port].layer = bank_idx[IDX_W-1:LMC_BANK_W];
        idle_cmd_s0[port].bank  = bank_idx[LMC_BANK_W-1:0];
      end
    end
  end

  // Choose each row port source in priority order
  lmc_row_cmd_t [1:0] row_sel_s0;
  row_kind_e    [1:0] row_kind_s0;
  logic         [1:0] row_chan_s0;
  logic               chan_excl_s0;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      row_sel_s0[p]  = '0;
      row_kind_s0[p] = ROW_NONE;
      row_chan_s0[p] = 1'b0;
      if ((p == 0) && maint_accept_s0) begin
        row_sel_s0[p]       = maint_cmd_s0;
        row_sel_s0[p].valid = 1'b1;
        row_kind_s0[p]      = ROW_MAINT;
        row_chan_s0[p]      = 1'b1;
      end else if ((p == 0) && prea_go_s0) begin
        row_sel_s0[p].valid      = 1'b1;
        row_sel_s0[p].op         = LMC_ROW_PREA;
        row_sel_s0[p].all_layers = 1'b1;
        row_kind_s0[p]           = ROW_PREA;
        row_chan_s0[p]           = 1'b1;
      end else if (forced_cmd_s0[p].valid) begin
        row_sel_s0[p]  = forced_cmd_s0[p];
        row_kind_s0[p] = ROW_REFRESH;
        row_chan_s0[p] = forced_chan_s0[p];
      end else if (entry_cmd_s0[p].valid) begin
        row_sel_s0[p]  = entry_cmd_s0[p];
        row_kind_s0[p] = ROW_ENTRY;
      end else if (polite_cmd_s0[p].valid) begin
        row_sel_s0[p]  = polite_cmd_s0[p];
        row_kind_s0[p] = ROW_REFRESH;
        row_chan_s0[p] = polite_chan_s0[p];
      end else if (idle_cmd_s0[p].valid) begin
        row_sel_s0[p]  = idle_cmd_s0[p];
        row_kind_s0[p] = ROW_IDLE;
      end
      row_bank_s0[p] = {merged ? 3'b000 : row_sel_s0[p].layer, row_sel_s0[p].bank};
    end
  end

  assign chan_excl_s0 = row_chan_s0[0];

  // Match the chosen banks against every queued entry
  logic       col_rd_any_hit;
  logic       col_wr_any_hit;
  logic       col_rd_any_conflict;
  logic       col_wr_any_conflict;
  logic [3:0] col_rd_dir_conflict;
  logic [3:0] col_wr_dir_conflict;
  logic [3:0] col_rd_dir_hit_unused;
  logic [3:0] col_wr_dir_hit_unused;

  lmc_sched_match #(
      .ENTRIES(RD_ENTRIES)
  ) u_col_rd_match (
      .bank_s0             (rd_bank),
      .hit_s0              (rd_hit),
      .conflict_s0         (rd_conflict),
      .dir_valid_s0        (rd_dir_valid),
      .urgent_s0           (rd_urgent),
      .qos_s0              (rd_qos),
      .exclude_s0          (col_rd_sel),
      .target_bank_s0      (col_bank_s0),
      .any_hit_s0          (col_rd_any_hit),
      .any_conflict_s0     (col_rd_any_conflict),
      .dir_hit_rank_s0     (col_rd_dir_hit_unused),
      .dir_conflict_rank_s0(col_rd_dir_conflict)
  );

  lmc_sched_match #(
      .ENTRIES(WR_ENTRIES)
  ) u_col_wr_match (
      .bank_s0             (wr_bank),
      .hit_s0              (wr_hit),
      .conflict_s0         (wr_conflict),
      .dir_valid_s0        (wr_dir_valid),
      .urgent_s0           (wr_urgent),
      .qos_s0              (wr_qos),
      .exclude_s0          (col_wr_sel),
      .target_bank_s0      (col_bank_s0),
      .any_hit_s0          (col_wr_any_hit),
      .any_conflict_s0     (col_wr_any_conflict),
      .dir_hit_rank_s0     (col_wr_dir_hit_unused),
      .dir_conflict_rank_s0(col_wr_dir_conflict)
  );

  logic [1:0]      row_rd_any_hit;
  logic [1:0]      row_wr_any_hit;
  logic [1:0][3:0] row_rd_dir_hit;
  logic [1:0][3:0] row_wr_dir_hit;
  logic [1:0]      row_rd_conflict_unused;
  logic [1:0]      row_wr_conflict_unused;
  logic [1:0][3:0] row_rd_dir_conflict_unused;
  logic [1:0][3:0] row_wr_dir_conflict_unused;

  for (genvar p = 0; p < 2; p++) begin : g_row_match
    lmc_sched_match #(
        .ENTRIES(RD_ENTRIES)
    ) u_row_rd_match (
        .bank_s0             (rd_bank),
        .hit_s0              (rd_hit),
        .conflict_s0         (rd_conflict),
        .dir_valid_s0        (rd_dir_valid),
        .urgent_s0           (rd_urgent),
        .qos_s0              (rd_qos),
        .exclude_s0          ('0),
        .target_bank_s0      (row_bank_s0[p]),
        .any_hit_s0          (row_rd_any_hit[p]),
        .any_conflict_s0     (row_rd_conflict_unused[p]),
        .dir_hit_rank_s0     (row_rd_dir_hit[p]),
        .dir_conflict_rank_s0(row_rd_dir_conflict_unused[p])
    );

    lmc_sched_match #(
        .ENTRIES(WR_ENTRIES)
    ) u_row_wr_match (
        .bank_s0             (wr_bank),
        .hit_s0              (wr_hit),
        .conflict_s0         (wr_conflict),
        .dir_valid_s0        (wr_dir_valid),
        .urgent_s0           (wr_urgent),
        .qos_s0              (wr_qos),
        .exclude_s0          ('0),
        .target_bank_s0      (row_bank_s0[p]),
        .any_hit_s0          (row_wr_any_hit[p]),
        .any_conflict_s0     (row_wr_conflict_unused[p]),
        .dir_hit_rank_s0     (row_wr_dir_hit[p]),
        .dir_conflict_rank_s0(row_wr_dir_conflict_unused[p])
    );
  end

  // Column command
  logic       col_issue_s0;
  logic [1:0] col_rank_s0;
  logic [3:0] col_outrank_mask;
  logic       col_auto_pre_s0;

  assign col_issue_s0 = ((in_order ? (head_found && head_col_ready) : head_found) || head_fast) && !chan_excl_s0;
  assign fast_take_s0 = head_fast && col_issue_s0;
  assign col_rank_s0 = {head_urgent, head_qos};
  assign col_outrank_mask = 4'b1110 << col_rank_s0;

  // Close the row after this access when nothing else hits it and another row waits
  assign col_auto_pre_s0 = (cfg.sched.page_idle == '0) ||
                           ((col_rd_any_conflict || col_wr_any_conflict) &&
                            !(col_rd_any_hit || col_wr_any_hit));

  // Hold hits to a bank whose conflicting request outranks them
  assign col_hold_set_s0 = col_issue_s0 && !in_order &&
                           |((col_rd_dir_conflict | col_wr_dir_conflict) & col_outrank_mask);

  assign sched_queue_pick.valid = col_issue_s0;
  assign sched_queue_pick.fast  = head_fast && !fast_q.valid;
  assign sched_queue_pick.src   = (col_take_wr && !head_fill) ? LMC_SRC_WRITE :
                                  col_take_wr ? LMC_SRC_FILL : LMC_SRC_READ;
  assign sched_queue_pick.entry = head_index;

  // Drop row commands that lose to a hit or collide with the column command
  lmc_row_cmd_t [1:0] row_issue_s0;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [3:0] keep_mask;
      logic       collide;
      keep_mask = 4'b1111 << entry_rank_s0[p];
      pre_veto_s0[p]  = (row_kind_s0[p] == ROW_ENTRY) && (row_sel_s0[p].op == LMC_ROW_PRE) && !in_order &&
                        |((row_rd_dir_hit[p] | row_wr_dir_hit[p]) & keep_mask);
      idle_veto_s0[p] = (row_kind_s0[p] == ROW_IDLE) && (row_rd_any_hit[p] || row_wr_any_hit[p]);
      collide         = col_issue_s0 && !row_chan_s0[p] &&
                        ((row_bank_s0[p] == col_bank_s0) ||
                         ((row_sel_s0[p].op == LMC_ROW_REFAB) &&
                          (row_bank_s0[p][IDX_W-1:LMC_BANK_W] == col_bank_s0[IDX_W-1:LMC_BANK_W])));
      row_issue_s0[p] = row_sel_s0[p];
      if (pre_veto_s0[p] || idle_veto_s0[p] || collide || ((p == 1) && chan_excl_s0)) begin
        row_issue_s0[p].valid = 1'b0;
      end
    end
  end

  // Next issue register
  always_comb begin
    cmd_d.row             = row_issue_s0;
    cmd_d.col.valid       = col_issue_s0;
    cmd_d.col.write       = col_take_wr && !head_fill;
    cmd_d.col.auto_pre    = col_auto_pre_s0;
    cmd_d.col.layer       = col_bank_s0[IDX_W-1:LMC_BANK_W];
    cmd_d.col.layer_group = merged && eight_layers && head_col[0];
    cmd_d.col.bank        = col_bank_s0[LMC_BANK_W-1:0];
    cmd_d.col.col         = head_col;
    cmd_d.col_src         = sched_queue_pick.src;
    cmd_d.col_entry       = head_index;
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
      .col_issue_s0        (col_issue_s0),
      .col_rd_sel_s0       (col_rd_sel),
      .col_wr_sel_s0       (col_wr_sel),
      .mode_write_s0       (mode_write_s0),
      .mode_change_s0      (mode_change_s0)
  );

  // Bursts in flight
  logic [3:0] burst_span;
  logic [7:0] inflight_q;
  logic [7:0] inflight_load;
  logic [7:0] inflight_d;
  logic       pwr_idle_q;

  always_comb begin
    if (merged) begin
      burst_span = timing.half_rate ? 4'd2 : 4'd1;
    end else begin
      unique case ({
        timing.half_rate, cfg.boot.layers_log2
      })
        3'b0_01: burst_span = 4'd2;
        3'b0_10: burst_span = 4'd4;
        3'b0_11: burst_span = 4'd7;
        3'b1_01: burst_span = 4'd4;
        3'b1_10: burst_span = 4'd7;
        default: burst_span = 4'd13;
      endcase
    end
  end

  // Count two more cycles for the PHY capture and completion
  always_comb begin
    inflight_load = 8'((cmd_s1.col.write ? timing.wl : timing.rl)) + 8'(burst_span) + 8'd2;
    inflight_d    = (inflight_q != '0) ? inflight_q - 8'd1 : '0;
    if (cmd_s1.col.valid && (inflight_load > inflight_d)) begin
      inflight_d = inflight_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
      pwr_idle_q <= 1'b0;
    end else begin
      inflight_q <= inflight_d;
      pwr_idle_q <= !(|rd_read_type) && !(|wr_read_type) && !(|wr_write_type) && !cmd_d.col.valid &&
                    (inflight_d == '0);
    end
  end

  assign sched_pwr_idle     = pwr_idle_q;
  assign sched_all_quiesced = quiesce_s0 && bank_all_closed && cmd_empty_s1 && (inflight_q == '0);

endmodule

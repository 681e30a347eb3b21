// Scheduler assertions

module lmc_scheduler_checker
  import lmc_pkg::*;
#(
    parameter int unsigned RD_ENTRIES = LMC_RD_ENTRIES,
    parameter int unsigned WR_ENTRIES = LMC_WR_ENTRIES
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input lmc_cfg_t                                               cfg,
    input lmc_sched_ent_t [   RD_ENTRIES-1:0]                     queue_sched_rd_ent,
    input lmc_sched_ent_t [   WR_ENTRIES-1:0]                     queue_sched_wr_ent,
    input lmc_pick_t                                              sched_queue_pick,
    input logic           [LMC_BANKS_MAX-1:0]                     bank_all_open,
    input logic           [LMC_BANKS_MAX-1:0][      LMC_ROW_W-1:0] bank_all_open_row,
    input logic                                                   bank_sched_powerdown,
    input logic           [LMC_BANK_IDX_W-1:0]                    fast_new_bank,
    input logic           [     LMC_ROW_W-1:0]                    fast_new_row,
    input logic                                                   static_stale,
    input lmc_cmd_issue_t                                         cmd_next,
    input logic                                                   seq_sched_quiesce,
    input logic                                                   init_sched_quiesce,
    input logic                                                   pwr_sched_quiesce,
    input lmc_row_cmd_t                                           init_sched_cmd,
    input lmc_row_cmd_t                                           seq_sched_cmd,
    input lmc_row_cmd_t                                           pwr_sched_cmd,
    input logic                                                   sched_init_ready,
    input logic                                                   sched_seq_ready,
    input logic                                                   sched_pwr_ready,
    input lmc_cmd_issue_t                                         sched_all_cmd,
    input logic           [   RD_ENTRIES-1:0]                     col_rd_grant_s0,
    input logic           [   WR_ENTRIES-1:0]                     col_wr_grant_s0,
    input logic           [              1:0][    RD_ENTRIES-1:0] row_rd_grant_s0,
    input logic           [              1:0][    WR_ENTRIES-1:0] row_wr_grant_s0,
    input logic           [   RD_ENTRIES-1:0]                     rd_row_cand,
    input logic           [   RD_ENTRIES-1:0]                     rd_col_cand,
    input logic           [   WR_ENTRIES-1:0]                     wr_row_cand,
    input logic           [   WR_ENTRIES-1:0]                     wr_col_cand,
    input lmc_sched_pkg::lmc_sched_stage_t [RD_ENTRIES-1:0]        rd_stage_q,
    input lmc_sched_pkg::lmc_sched_stage_t [WR_ENTRIES-1:0]        wr_stage_q,
    input logic                                                   in_order_s1,
    input logic           [LMC_LAYERS_MAX-1:0]                    slot_sched_rd_ok,
    input logic           [LMC_LAYERS_MAX-1:0]                    slot_sched_wr_ok,
    input logic           [LMC_BANKS_MAX-1:0]                     bank_sched_act_ok,
    input logic           [LMC_BANKS_MAX-1:0]                     bank_sched_pre_ok,
    input logic           [LMC_BANKS_MAX-1:0]                     bank_sched_rd_ok,
    input logic           [LMC_BANKS_MAX-1:0]                     bank_sched_wr_ok,
    input lmc_ref_req_t   [LMC_LAYERS_MAX-1:0]                    ref_sched_req,
    input logic           [LMC_LAYERS_MAX-1:0]                    ref_serve_s0,
    input logic           [LMC_BANKS_MAX-1:0]                     ref_close_next_s0,
    input logic                                                   mode_write_s0
);

  logic                                                  merged;
  logic                                                  quiesce;
  logic         [               1:0]                     row_valid;
  logic         [               1:0]                     row_act;
  logic         [               1:0]                     row_chan;
  logic         [               1:0][LMC_BANK_IDX_W-1:0] row_bank;
  logic         [LMC_BANK_IDX_W-1:0]                     col_bank;
  lmc_row_cmd_t                                          maint_cmd;
  logic                                                  merged_layer_ok;
  logic                                                  registered_bank_ok;

  assign merged  = cfg.boot.merged;
  assign quiesce = seq_sched_quiesce || init_sched_quiesce || pwr_sched_quiesce;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      row_valid[p] = sched_all_cmd.row[p].valid;
      row_act[p] = row_valid[p] && (sched_all_cmd.row[p].op == LMC_ROW_ACT);
      row_chan[p]  = row_valid[p] &&
                     ((sched_all_cmd.row[p].op inside {LMC_ROW_PREA, LMC_ROW_PDE, LMC_ROW_PDX, LMC_ROW_SRE,
                                                       LMC_ROW_SRX, LMC_ROW_MRW}) ||
                      ((sched_all_cmd.row[p].op == LMC_ROW_REFAB) && sched_all_cmd.row[p].all_layers));
      row_bank[p] = {merged ? 3'b000 : sched_all_cmd.row[p].layer, sched_all_cmd.row[p].bank};
    end
    col_bank = {merged ? 3'b000 : sched_all_cmd.col.layer, sched_all_cmd.col.bank};
    if (init_sched_cmd.valid) begin
      maint_cmd = init_sched_cmd;
    end else if (seq_sched_cmd.valid) begin
      maint_cmd = seq_sched_cmd;
    end else begin
      maint_cmd = pwr_sched_cmd;
    end
  end

  // One-hot picks
  a_col_rd_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(col_rd_grant_s0));
  a_col_wr_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(col_wr_grant_s0));
  a_row0_rd_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(row_rd_grant_s0[0]));
  a_row0_wr_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(row_wr_grant_s0[0]));
  a_row1_rd_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(row_rd_grant_s0[1]));
  a_row1_wr_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(row_wr_grant_s0[1]));

  // Find the banks with a column and with a precharge candidate in the stage-1 register
  logic [LMC_BANKS_MAX-1:0] stage_col_bank;
  logic [LMC_BANKS_MAX-1:0] stage_pre_bank;

  always_comb begin
    stage_col_bank = '0;
    stage_pre_bank = '0;
    for (int i = 0; i < RD_ENTRIES; i++) begin
      stage_col_bank[rd_stage_q[i].bank] |= rd_stage_q[i].col_cand;
      stage_pre_bank[rd_stage_q[i].bank] |= rd_stage_q[i].row_cand && !rd_stage_q[i].act;
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      stage_col_bank[wr_stage_q[i].bank] |= wr_stage_q[i].col_cand;
      stage_pre_bank[wr_stage_q[i].bank] |= wr_stage_q[i].row_cand && !wr_stage_q[i].act;
    end
  end

  // Check that the bank policy never offers a bank a column command and a precharge together. In order, only the
  // head may issue, so the policy is off there.
  a_stage_col_pre_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !in_order_s1 |-> ((stage_col_bank & stage_pre_bank) == '0));

  // Never pick an entry that is not valid
  a_pick_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_queue_pick.valid && !sched_queue_pick.fast && (sched_queue_pick.src == LMC_SRC_READ) |->
      (32'(sched_queue_pick.entry) < RD_ENTRIES) && queue_sched_rd_ent[sched_queue_pick.entry].valid);

  a_pick_write_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_queue_pick.valid && (sched_queue_pick.src != LMC_SRC_READ) |->
      (32'(sched_queue_pick.entry) < WR_ENTRIES) && queue_sched_wr_ent[sched_queue_pick.entry].valid &&
      (queue_sched_wr_ent[sched_queue_pick.entry].fill == (sched_queue_pick.src == LMC_SRC_FILL)));

  a_pick_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_queue_pick.valid |=>
      sched_all_cmd.col.valid && (sched_all_cmd.col_entry == $past(
      sched_queue_pick.entry
  )) && (sched_all_cmd.col_src == $past(
      sched_queue_pick.src
  )));

  a_pick_only_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sched_queue_pick.valid |=> !sched_all_cmd.col.valid);

  // Merged entries use layer 0 of the bank index
  always_comb begin
    merged_layer_ok = 1'b1;
    for (int i = 0; i < RD_ENTRIES; i++) begin
      if (queue_sched_rd_ent[i].valid && queue_sched_rd_ent[i].bank[LMC_BANK_IDX_W-1:LMC_BANK_W] != '0) begin
        merged_layer_ok = 1'b0;
      end
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      if (queue_sched_wr_ent[i].valid && queue_sched_wr_ent[i].bank[LMC_BANK_IDX_W-1:LMC_BANK_W] != '0) begin
        merged_layer_ok = 1'b0;
      end
    end
  end

  // A candidate looked up with a registered bank index still holds that bank
  always_comb begin
    registered_bank_ok = 1'b1;
    for (int i = 0; i < RD_ENTRIES; i++) begin
      if ((rd_row_cand[i] || rd_col_cand[i]) &&
          (!queue_sched_rd_ent[i].valid || (rd_stage_q[i].bank != queue_sched_rd_ent[i].bank))) begin
        registered_bank_ok = 1'b0;
      end
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      if ((wr_row_cand[i] || wr_col_cand[i]) &&
          (!queue_sched_wr_ent[i].valid || (wr_stage_q[i].bank != queue_sched_wr_ent[i].bank))) begin
        registered_bank_ok = 1'b0;
      end
    end
  end

  a_registered_bank :
  assert property (@(posedge clk) disable iff (!rst_n) registered_bank_ok);

  a_merged_layer_zero :
  assert property (@(posedge clk) disable iff (!rst_n) merged |-> merged_layer_ok);

  // Slot exclusivity rests on this rule. Readiness does not count the column command of the cycle before, so
  // back-to-back column commands keep their direction, and change layer in the independent organization. The
  // merged rank takes no back-to-back column commands at half rate.
  logic         col_prev_valid;
  lmc_col_cmd_t col_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_prev_valid <= 1'b0;
      col_prev       <= '0;
    end else begin
      col_prev_valid <= sched_all_cmd.col.valid;
      col_prev       <= sched_all_cmd.col;
    end
  end

  a_col_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_all_cmd.col.valid && col_prev_valid |->
      (sched_all_cmd.col.write == col_prev.write) &&
      (merged ? !cfg.timing[cfg.timing_sel].half_rate : (sched_all_cmd.col.layer != col_prev.layer)));

  // Slot admission seen two cycles before the issue, as the look-ahead contract states
  logic [1:0][LMC_LAYERS_MAX-1:0] slot_rd_ok_hist;
  logic [1:0][LMC_LAYERS_MAX-1:0] slot_wr_ok_hist;
  logic [     LMC_LAYER_W-1:0]    col_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_rd_ok_hist <= '0;
      slot_wr_ok_hist <= '0;
    end else begin
      slot_rd_ok_hist <= {slot_rd_ok_hist[0], slot_sched_rd_ok};
      slot_wr_ok_hist <= {slot_wr_ok_hist[0], slot_sched_wr_ok};
    end
  end

  assign col_slot = merged ? LMC_LAYER_W'(sched_all_cmd.col.layer_group) : sched_all_cmd.col.layer;

  a_col_admitted :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_all_cmd.col.valid |->
      (sched_all_cmd.col.write ? slot_wr_ok_hist[1][col_slot] : slot_rd_ok_hist[1][col_slot]));

  // A fast pick is a read
  a_fast_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_queue_pick.valid && sched_queue_pick.fast |-> sched_queue_pick.src == LMC_SRC_READ);

  // A new fast pick hits the row that is open now, although it was decided from a registered copy
  a_fast_open_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_queue_pick.valid && sched_queue_pick.fast |->
      bank_all_open[fast_new_bank] && (bank_all_open_row[fast_new_bank] == fast_new_row));

  // No column command is picked in power-down
  a_col_powerdown :
  assert property (@(posedge clk) disable iff (!rst_n) bank_sched_powerdown |-> !sched_queue_pick.valid);

  // The registered configuration copy never differs from the active one when an entry or refresh command is picked
  logic static_cmd;

  always_comb begin
    static_cmd = cmd_next.col.valid;
    for (int p = 0; p < 2; p++) begin
      if (cmd_next.row[p].valid &&
          (cmd_next.row[p].op inside {LMC_ROW_ACT, LMC_ROW_PRE, LMC_ROW_REFPB, LMC_ROW_REFAB})) begin
        static_cmd = 1'b1;
      end
    end
  end

  a_static_copy :
  assert property (@(posedge clk) disable iff (!rst_n) static_cmd |-> !static_stale);

  // Row ports
  a_row_layers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid[0] && row_valid[1] |->
      !sched_all_cmd.row[0].all_layers && !sched_all_cmd.row[1].all_layers &&
      (sched_all_cmd.row[0].layer != sched_all_cmd.row[1].layer));

  a_row1_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid[1] |-> !merged && sched_all_cmd.row[1].layer[0]);

  a_row0_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid[0] && !row_chan[0] && !merged |-> !sched_all_cmd.row[0].layer[0]);

  a_chan_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_chan[0] |-> !row_valid[1] && !sched_all_cmd.col.valid);

  a_chan_port0 :
  assert property (@(posedge clk) disable iff (!rst_n) !row_chan[1]);

  // Open-row table
  a_act_closed0 :
  assert property (@(posedge clk) disable iff (!rst_n) row_act[0] |-> !bank_all_open[row_bank[0]]);

  a_act_closed1 :
  assert property (@(posedge clk) disable iff (!rst_n) row_act[1] |-> !bank_all_open[row_bank[1]]);

  a_col_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_all_cmd.col.valid |-> bank_all_open[col_bank]);

  a_row_col_apart0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid[0] && !row_chan[0] && sched_all_cmd.col.valid |-> row_bank[0] != col_bank);

  a_row_col_apart1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid[1] && sched_all_cmd.col.valid |-> row_bank[1] != col_bank);

  // Quiesce
  a_quiesce_no_act :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      quiesce
  ) |-> !row_act[0] && !row_act[1]);

  a_quiesce_no_col :
  assert property (@(posedge clk) disable iff (!rst_n) $past(quiesce) |-> !sched_all_cmd.col.valid);

  // Maintenance handshakes
  a_ready_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {sched_init_ready, sched_seq_ready, sched_pwr_ready}
  ));

  a_init_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sched_init_ready |-> init_sched_cmd.valid);

  a_seq_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_seq_ready |-> seq_sched_cmd.valid && !init_sched_cmd.valid);

  a_pwr_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_pwr_ready |-> pwr_sched_cmd.valid && !init_sched_cmd.valid && !seq_sched_cmd.valid);

  a_maint_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_init_ready || sched_seq_ready || sched_pwr_ready |=>
      row_valid[0] && (sched_all_cmd.row[0].op == $past(
      maint_cmd.op
  )) && (sched_all_cmd.row[0].mr_addr == $past(
      maint_cmd.mr_addr
  )) && (sched_all_cmd.row[0].mr_data == $past(
      maint_cmd.mr_data
  )));

  // Bank progress. A free bank, one with a request of the current direction, no forced refresh and readiness for
  // the next command of each such request, holds a stage-1 candidate one cycle later. A bank therefore waits at
  // most one cycle longer than its readiness is withheld.
  logic [LMC_BANKS_MAX-1:0] bank_request;
  logic [LMC_BANKS_MAX-1:0] bank_unready;
  logic [LMC_BANKS_MAX-1:0] bank_forced;
  logic [LMC_BANKS_MAX-1:0] bank_free;
  logic [LMC_BANKS_MAX-1:0] bank_candidate;

  function automatic logic request_ready(input lmc_sched_ent_t ent);
    logic [LMC_LAYER_W-1:0] slot;
    logic                   slot_ok;
    logic                   col_ok;
    logic                   ready;
    slot = merged ? LMC_LAYER_W'((cfg.boot.layers_log2 == 2'd3) && ent.col[0]) :
                    ent.bank[LMC_BANK_IDX_W-1:LMC_BANK_W];
    slot_ok = mode_write_s0 ? slot_sched_wr_ok[slot] : slot_sched_rd_ok[slot];
    col_ok = mode_write_s0 ? bank_sched_wr_ok[ent.bank] : bank_sched_rd_ok[ent.bank];
    if (ent.row_state == LMC_ROWST_CLOSED) begin
      ready = bank_sched_act_ok[ent.bank];
    end else if (ent.row_state == LMC_ROWST_CONFLICT) begin
      ready = bank_sched_pre_ok[ent.bank];
    end else begin
      ready = col_ok && slot_ok;
    end
    return ready;
  endfunction

  // Gather requests and readiness per bank
  always_comb begin
    bank_request = '0;
    bank_unready = '0;
    for (int i = 0; i < RD_ENTRIES; i++) begin
      if (queue_sched_rd_ent[i].valid && !mode_write_s0) begin
        bank_request[queue_sched_rd_ent[i].bank] = 1'b1;
        bank_unready[queue_sched_rd_ent[i].bank] |= !request_ready(queue_sched_rd_ent[i]);
      end
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      if (queue_sched_wr_ent[i].valid && (queue_sched_wr_ent[i].fill != mode_write_s0)) begin
        bank_request[queue_sched_wr_ent[i].bank] = 1'b1;
        bank_unready[queue_sched_wr_ent[i].bank] |= !request_ready(queue_sched_wr_ent[i]);
      end
    end
  end

  // Mark the banks of forced refreshes and the banks held after them
  always_comb begin
    for (int b = 0; b < LMC_BANKS_MAX; b++) begin
      lmc_ref_req_t          refresh;
      logic [LMC_BANK_W-1:0] bank;
      refresh = ref_sched_req[b/LMC_BANKS_PER_LAYER];
      bank = LMC_BANK_W'(b % LMC_BANKS_PER_LAYER);
      bank_forced[b] = refresh.valid && refresh.forced &&
                       (cfg.power.all_bank || (refresh.bank == bank) ||
                        (refresh.hold_next && (lmc_ref_next_bank(refresh.bank) == bank)));
    end
  end

  // Collect the registered candidates per bank
  always_comb begin
    bank_candidate = '0;
    for (int i = 0; i < RD_ENTRIES; i++) begin
      if (rd_stage_q[i].row_cand || rd_stage_q[i].col_cand) begin
        bank_candidate[rd_stage_q[i].bank] = 1'b1;
      end
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      if (wr_stage_q[i].row_cand || wr_stage_q[i].col_cand) begin
        bank_candidate[wr_stage_q[i].bank] = 1'b1;
      end
    end
  end

  assign bank_free = static_stale ? '0 : (bank_request & ~bank_unready & ~bank_forced);

  // Keep the free banks for the check at the next edge
  logic [LMC_BANKS_MAX-1:0] bank_free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_free_q <= '0;
    end else begin
      bank_free_q <= bank_free;
    end
  end

  a_bank_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bank_free != '0) |=> ((bank_candidate & bank_free_q) == bank_free_q));

  // A forced refresh serves its snapshot only while the refresh unit allows it, which it does only for a refresh
  // forced from below a debt of 5 and never at a debt of 7 or more
  for (genvar l = 0; l < LMC_LAYERS_MAX; l++) begin : g_serve
    a_serve_allowed :
    assert property (@(posedge clk) disable iff (!rst_n)
      ref_serve_s0[l] |-> ref_sched_req[l].valid && ref_sched_req[l].forced && ref_sched_req[l].serve);
  end

  // Stage 1 registers no activate or column candidate for a bank that it saw closing for a refresh or held after
  // one
  logic [LMC_BANKS_MAX-1:0] stage_open_bank;
  logic [LMC_BANKS_MAX-1:0] closing_q;

  always_comb begin
    stage_open_bank = stage_col_bank;
    for (int i = 0; i < RD_ENTRIES; i++) begin
      stage_open_bank[rd_stage_q[i].bank] |= rd_stage_q[i].row_cand && rd_stage_q[i].act;
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      stage_open_bank[wr_stage_q[i].bank] |= wr_stage_q[i].row_cand && wr_stage_q[i].act;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing_q <= '0;
    end else begin
      closing_q <= ref_close_next_s0;
    end
  end

  a_refresh_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (stage_open_bank & closing_q) == '0);

endmodule

bind lmc_scheduler lmc_scheduler_checker #(
    .RD_ENTRIES(RD_ENTRIES),
    .WR_ENTRIES(WR_ENTRIES)
) u_lmc_scheduler_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg               (cfg),
    .queue_sched_rd_ent(queue_sched_rd_ent),
    .queue_sched_wr_ent(queue_sched_wr_ent),
    .sched_queue_pick  (sched_queue_pick),
    .bank_all_open     (bank_all_open),
    .bank_all_open_row (bank_all_open_row),
    .bank_sched_powerdown(bank_sched_powerdown),
    .fast_new_bank     (fast_new_s0.bank),
    .fast_new_row      (map_queue_req.addr.row),
    .static_stale      (static_q != static_d),
    .cmd_next          (cmd_d),
    .seq_sched_quiesce (seq_sched_quiesce),
    .init_sched_quiesce(init_sched_quiesce),
    .pwr_sched_quiesce (pwr_sched_quiesce),
    .init_sched_cmd    (init_sched_cmd),
    .seq_sched_cmd     (seq_sched_cmd),
    .pwr_sched_cmd     (pwr_sched_cmd),
    .sched_init_ready  (sched_init_ready),
    .sched_seq_ready   (sched_seq_ready),
    .sched_pwr_ready   (sched_pwr_ready),
    .sched_all_cmd     (sched_all_cmd),
    .col_rd_grant_s0   (col_rd_grant_s0),
    .col_wr_grant_s0   (col_wr_grant_s0),
    .row_rd_grant_s0   (u_rows.rd_grant),
    .row_wr_grant_s0   (u_rows.wr_grant),
    .rd_row_cand       (rd_row_cand),
    .rd_col_cand       (rd_col_cand),
    .wr_row_cand       (wr_row_cand),
    .wr_col_cand       (wr_col_cand),
    .rd_stage_q        (rd_stage_q),
    .wr_stage_q        (wr_stage_q),
    .in_order_s1       (in_order_q),
    .slot_sched_rd_ok  (slot_sched_rd_ok),
    .slot_sched_wr_ok  (slot_sched_wr_ok),
    .bank_sched_act_ok (bank_sched_act_ok),
    .bank_sched_pre_ok (bank_sched_pre_ok),
    .bank_sched_rd_ok  (bank_sched_rd_ok),
    .bank_sched_wr_ok  (bank_sched_wr_ok),
    .ref_sched_req     (ref_sched_req),
    .ref_serve_s0      (ref_serve_s0),
    .ref_close_next_s0 (ref_close_next_s0),
    .mode_write_s0     (mode_write_s0)
);

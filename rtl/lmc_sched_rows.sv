// Scheduler row ports

module lmc_sched_rows
  import lmc_pkg::*;
  import lmc_sched_pkg::*;
#(
    parameter int unsigned RD_ENTRIES = 64,
    parameter int unsigned WR_ENTRIES = 64
) (
    input  logic                                              merged,
    input  logic                                              in_order,
    input  logic             [LMC_LAYERS_MAX-1:0]             layer_active,
    input  lmc_cmd_issue_t                                    cmd_s1,
    input  logic                                              cmd_empty_s1,
    input  logic             [            15:0]               chan_ok_s1,
    input  logic             [ LMC_BANKS_MAX-1:0]             pre_ok_s1,
    input  logic             [ LMC_BANKS_MAX-1:0]             pre_block_s0,
    input  logic             [ LMC_BANKS_MAX-1:0]             bank_all_open,
    input  logic             [ LMC_BANKS_MAX-1:0]             idle_expired_s0,
    input  logic             [ LMC_BANKS_MAX-1:0]             hit_any_s1,
    input  lmc_row_cmd_t                                      init_sched_cmd,
    input  lmc_row_cmd_t                                      seq_sched_cmd,
    input  lmc_row_cmd_t                                      pwr_sched_cmd,
    input  logic                                              pwr_sched_yield,
    input  logic                                              bank_sched_powerdown,
    input  logic                                              host_sched_wake,
    input  logic                                              quiesce_s0,
    input  logic                                              entry_hold_s0,
    input  lmc_row_cmd_t     [               1:0]             forced_cmd_s0,
    input  logic             [               1:0]             forced_chan_s0,
    input  lmc_row_cmd_t     [               1:0]             polite_cmd_s0,
    input  logic             [               1:0]             polite_chan_s0,
    input  logic                                              fast_valid_s0,
    input  logic             [LMC_BANK_IDX_W-1:0]             fast_bank_s0,
    input  logic             [    RD_ENTRIES-1:0]             rd_row_cand_s0,
    input  logic             [    WR_ENTRIES-1:0]             wr_row_cand_s0,
    input  logic             [    RD_ENTRIES-1:0][       1:0] rd_class_s1,
    input  logic             [    WR_ENTRIES-1:0][       1:0] wr_class_s1,
    input  logic             [    RD_ENTRIES-1:0]             rd_odd_s1,
    input  logic             [    WR_ENTRIES-1:0]             wr_odd_s1,
    input  lmc_sched_stage_t [    RD_ENTRIES-1:0]             rd_stage_s1,
    input  lmc_sched_stage_t [    WR_ENTRIES-1:0]             wr_stage_s1,
    input  logic             [    RD_ENTRIES-1:0][RD_ENTRIES-1:0] queue_sched_rd_older,
    input  logic             [    WR_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_wr_older,
    input  logic                                              head_found_s0,
    input  logic                                              head_row_ready_s0,
    input  logic                                              head_odd_s0,
    input  lmc_sched_field_t                                  head_field_s0,
    output logic                                              sched_init_ready,
    output logic                                              sched_seq_ready,
    output logic                                              sched_pwr_ready,
    input  logic                                              col_issue_s0,
    output lmc_row_cmd_t     [               1:0]             row_issue_s0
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

  // Power-down exit straight from the host wake, since nothing else can issue in power-down
  logic pdx_pending_s1;
  logic pdx_take_s0;
  logic pwr_pdx_s0;

  assign pdx_pending_s1 = cmd_s1.row[0].valid && (cmd_s1.row[0].op == LMC_ROW_PDX);
  assign pwr_pdx_s0     = pwr_sched_cmd.valid && (pwr_sched_cmd.op == LMC_ROW_PDX);

  // Maintenance commands
  lmc_row_cmd_t maint_cmd_s0;
  logic         maint_pending_s0;
  logic         maint_accept_s0;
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

  // Apply the host wake last, since it arrives late in the cycle
  logic maint_ready_s0;
  logic pdx_ready_s0;
  logic pwr_turn_s0;
  logic pwr_yield_s0;

  assign maint_pending_s0 = init_sched_cmd.valid || seq_sched_cmd.valid || pwr_sched_cmd.valid;
  assign maint_ready_s0   = maint_pending_s0 && cmd_empty_s1 && chan_ok_s1[maint_cmd_s0.op];
  assign pdx_ready_s0     = bank_sched_powerdown && chan_ok_s1[LMC_ROW_PDX] && !pdx_pending_s1;
  assign pdx_take_s0      = pdx_ready_s0 && host_sched_wake;
  assign pwr_yield_s0     = pwr_turn_s0 && pwr_sched_yield;
  assign maint_accept_s0  = maint_ready_s0 && !pdx_take_s0 && !(host_sched_wake && pwr_yield_s0);
  assign pwr_turn_s0      = !init_sched_cmd.valid && !seq_sched_cmd.valid;
  assign sched_init_ready = host_sched_wake ? (maint_ready_s0 && !pdx_ready_s0 && init_sched_cmd.valid) :
                                              (maint_ready_s0 && init_sched_cmd.valid);
  assign sched_seq_ready  = host_sched_wake ? (maint_ready_s0 && !pdx_ready_s0 && !init_sched_cmd.valid &&
                                               seq_sched_cmd.valid) :
                                              (maint_ready_s0 && !init_sched_cmd.valid && seq_sched_cmd.valid);
  assign sched_pwr_ready  = host_sched_wake ? (pwr_turn_s0 && (pdx_ready_s0 ? pwr_pdx_s0 :
                                                               (maint_ready_s0 && !pwr_sched_yield))) :
                                              (pwr_turn_s0 && maint_ready_s0);

  // Precharge all under quiesce even while a maintenance command waits, since that command may need closed banks
  assign prea_go_s0 = quiesce_s0 && cmd_empty_s1 && (|bank_all_open) && chan_ok_s1[LMC_ROW_PREA];

  // Oldest row candidate per port and queue
  logic [1:0][RD_ENTRIES-1:0] rd_grant;
  logic [1:0][WR_ENTRIES-1:0] wr_grant;
  logic [1:0]                 rd_found;
  logic [1:0]                 wr_found;
  logic [1:0][           1:0] rd_class_top;
  logic [1:0][           1:0] wr_class_top;

  for (genvar p = 0; p < 2; p++) begin : g_pick
    lmc_sched_pick #(
        .ENTRIES(RD_ENTRIES)
    ) u_rd_pick (
        .cand_s0     (in_order ? '0 : (rd_row_cand_s0 & (p == 1 ? rd_odd_s1 : ~rd_odd_s1))),
        .class_s0    (rd_class_s1),
        .older_s0    (queue_sched_rd_older),
        .class_enable(1'b1),
        .grant_s0    (rd_grant[p]),
        .found_s0    (rd_found[p]),
        .class_top_s0(rd_class_top[p])
    );

    lmc_sched_pick #(
        .ENTRIES(WR_ENTRIES)
    ) u_wr_pick (
        .cand_s0     (in_order ? '0 : (wr_row_cand_s0 & (p == 1 ? wr_odd_s1 : ~wr_odd_s1))),
        .class_s0    (wr_class_s1),
        .older_s0    (queue_sched_wr_older),
        .class_enable(1'b1),
        .grant_s0    (wr_grant[p]),
        .found_s0    (wr_found[p]),
        .class_top_s0(wr_class_top[p])
    );
  end

  // Entry row command per port, from the registered fields of the grant
  lmc_row_cmd_t [1:0] entry_cmd_s0;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic                             take_wr;
      logic             [    IDX_W-1:0] bank_idx;
      logic             [LMC_ROW_W-1:0] row;
      logic                             act;

      take_wr  = wr_found[p] && (!rd_found[p] || (wr_class_top[p] > rd_class_top[p]));
      bank_idx = '0;
      row      = '0;
      act      = 1'b0;
      for (int i = 0; i < RD_ENTRIES; i++) begin
        if (rd_grant[p][i] && !take_wr) begin
          bank_idx |= rd_stage_s1[i].bank;
          row |= rd_stage_s1[i].row;
          act |= rd_stage_s1[i].act;
        end
      end
      for (int i = 0; i < WR_ENTRIES; i++) begin
        if (wr_grant[p][i] && take_wr) begin
          bank_idx |= wr_stage_s1[i].bank;
          row |= wr_stage_s1[i].row;
          act |= wr_stage_s1[i].act;
        end
      end

      // In order, the head alone may issue a row command
      if (in_order) begin
        entry_cmd_s0[p].valid = head_found_s0 && head_row_ready_s0 && (head_odd_s0 == (p == 1));
        bank_idx              = head_field_s0.bank;
        row                   = head_field_s0.row;
        act                   = head_field_s0.act;
      end else begin
        entry_cmd_s0[p].valid = rd_found[p] || wr_found[p];
      end
      entry_cmd_s0[p].valid      = entry_cmd_s0[p].valid && !entry_hold_s0;
      entry_cmd_s0[p].op         = act ? LMC_ROW_ACT : LMC_ROW_PRE;
      entry_cmd_s0[p].all_layers = merged;
      entry_cmd_s0[p].layer      = bank_idx[IDX_W-1:LMC_BANK_W];
      entry_cmd_s0[p].bank       = bank_idx[LMC_BANK_W-1:0];
      entry_cmd_s0[p].row        = act ? row : '0;
      entry_cmd_s0[p].mr_addr    = '0;
      entry_cmd_s0[p].mr_data    = '0;
    end
  end

  // Idle-page precharge per port, never to a bank that a queued entry hits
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
      if (!entry_hold_s0 && bank_all_open[b] && idle_expired_s0[b] && pre_ok_s1[b] && !pre_block_s0[b] &&
          !hit_any_s1[b] && layer_active[bank_idx[IDX_W-1:LMC_BANK_W]]) begin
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

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      row_sel_s0[p]  = '0;
      row_kind_s0[p] = ROW_NONE;
      row_chan_s0[p] = 1'b0;
      if ((p == 0) && pdx_take_s0) begin
        row_sel_s0[p].valid      = 1'b1;
        row_sel_s0[p].op         = LMC_ROW_PDX;
        row_sel_s0[p].all_layers = 1'b1;
        row_kind_s0[p]           = ROW_MAINT;
        row_chan_s0[p]           = 1'b1;
      end else if ((p == 0) && maint_accept_s0) begin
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
    end
  end

  // Hold a channel refresh behind a column command. The column slot does not wait for the row ports, and a
  // refresh of the whole rank needs closed banks, so the two do not meet in practice.
  logic ref_yield_s0;

  assign ref_yield_s0 = (row_kind_s0[0] == ROW_REFRESH) && row_chan_s0[0] && col_issue_s0;

  // Keep refresh and idle precharges off the bank of a fast-path read, which stage 1 has not seen
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic fast_bank_hit;
      fast_bank_hit   = fast_valid_s0 && (row_sel_s0[p].op == LMC_ROW_PRE) &&
                        ((row_kind_s0[p] == ROW_IDLE) || (row_kind_s0[p] == ROW_REFRESH)) &&
                        ({merged ? 3'b000 : row_sel_s0[p].layer, row_sel_s0[p].bank} == fast_bank_s0);
      row_issue_s0[p] = row_sel_s0[p];
      if (fast_bank_hit || ((p == 0) && ref_yield_s0) || ((p == 1) && row_chan_s0[0])) begin
        row_issue_s0[p].valid = 1'b0;
      end
    end
  end

endmodule

// Column rule proof harness

module lmc_sched_formal
  import lmc_pkg::*;
#(
  parameter int unsigned RD_ENTRIES = 2,
  parameter int unsigned WR_ENTRIES = 2
) (
  input logic                                           clk,
  input logic                                           rst_n,
  input lmc_cfg_t                                       cfg,
  input lmc_sched_ent_t [RD_ENTRIES-1:0]                queue_sched_rd_ent,
  input lmc_sched_ent_t [WR_ENTRIES-1:0]                queue_sched_wr_ent,
  input logic           [RD_ENTRIES-1:0][RD_ENTRIES-1:0] queue_sched_rd_older,
  input logic           [WR_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_wr_older,
  input logic           [RD_ENTRIES-1:0][RD_ENTRIES-1:0] queue_sched_rd_same,
  input logic           [WR_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_wr_same,
  input logic           [RD_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_rw_same,
  input logic           [6:0]                           queue_sched_rd_count,
  input logic           [6:0]                           queue_sched_wr_count,
  input logic           [$clog2(RD_ENTRIES)-1:0]        queue_sched_rd_free,
  input lmc_req_t                                       map_queue_req,
  input logic                                           map_queue_valid,
  input logic                                           queue_map_rd_ready,
  input logic           [RD_ENTRIES-1:0]                queue_sched_rd_due,
  input logic           [WR_ENTRIES-1:0]                queue_sched_wr_due,
  input logic           [LMC_BANKS_MAX-1:0]             bank_sched_act_ok,
  input logic           [LMC_BANKS_MAX-1:0]             bank_sched_pre_ok,
  input logic           [LMC_BANKS_MAX-1:0]             bank_sched_rd_ok,
  input logic           [LMC_BANKS_MAX-1:0]             bank_sched_wr_ok,
  input logic           [LMC_BANKS_MAX-1:0]             bank_sched_refpb_ok,
  input logic           [LMC_LAYERS_MAX-1:0]            bank_sched_refab_ok,
  input logic           [15:0]                          bank_sched_chan_ok,
  input logic           [LMC_BANKS_MAX-1:0]             bank_all_open,
  input logic [LMC_BANKS_MAX-1:0][LMC_ROW_W-1:0]        bank_all_open_row,
  input logic                                           bank_all_closed,
  input logic           [LMC_LAYERS_MAX-1:0]            slot_sched_rd_ok,
  input logic           [LMC_LAYERS_MAX-1:0]            slot_sched_wr_ok,
  input lmc_ref_req_t   [LMC_LAYERS_MAX-1:0]            ref_sched_req,
  input lmc_row_cmd_t                                   pwr_sched_cmd,
  input logic                                           pwr_sched_yield,
  input logic                                           bank_sched_powerdown,
  input logic                                           host_sched_wake,
  input lmc_row_cmd_t                                   seq_sched_cmd,
  input lmc_row_cmd_t                                   init_sched_cmd,
  input logic                                           seq_sched_quiesce,
  input logic                                           init_sched_quiesce,
  input logic                                           pwr_sched_quiesce
);

  lmc_pick_t      sched_queue_pick;
  logic [WR_ENTRIES-1:0] sched_queue_wr_closed;
  logic           sched_pwr_ready;
  logic           sched_seq_ready;
  logic           sched_init_ready;
  logic           sched_all_quiesced;
  logic           sched_pwr_idle;
  lmc_cmd_issue_t sched_all_cmd;

  lmc_scheduler #(
    .RD_ENTRIES (RD_ENTRIES),
    .WR_ENTRIES (WR_ENTRIES)
  ) dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg                  (cfg),
    .queue_sched_rd_ent   (queue_sched_rd_ent),
    .queue_sched_wr_ent   (queue_sched_wr_ent),
    .queue_sched_rd_older (queue_sched_rd_older),
    .queue_sched_wr_older (queue_sched_wr_older),
    .queue_sched_rd_same  (queue_sched_rd_same),
    .queue_sched_wr_same  (queue_sched_wr_same),
    .queue_sched_rw_same  (queue_sched_rw_same),
    .queue_sched_rd_count (queue_sched_rd_count),
    .queue_sched_wr_count (queue_sched_wr_count),
    .queue_sched_rd_free  (queue_sched_rd_free),
    .map_queue_req        (map_queue_req),
    .map_queue_valid      (map_queue_valid),
    .queue_map_rd_ready   (queue_map_rd_ready),
    .sched_queue_wr_closed(sched_queue_wr_closed),
    .queue_sched_rd_due   (queue_sched_rd_due),
    .queue_sched_wr_due   (queue_sched_wr_due),
    .sched_queue_pick     (sched_queue_pick),
    .bank_sched_act_ok    (bank_sched_act_ok),
    .bank_sched_pre_ok    (bank_sched_pre_ok),
    .bank_sched_rd_ok     (bank_sched_rd_ok),
    .bank_sched_wr_ok     (bank_sched_wr_ok),
    .bank_sched_refpb_ok  (bank_sched_refpb_ok),
    .bank_sched_refab_ok  (bank_sched_refab_ok),
    .bank_sched_chan_ok   (bank_sched_chan_ok),
    .bank_all_open        (bank_all_open),
    .bank_all_open_row    (bank_all_open_row),
    .bank_all_closed      (bank_all_closed),
    .slot_sched_rd_ok     (slot_sched_rd_ok),
    .slot_sched_wr_ok     (slot_sched_wr_ok),
    .ref_sched_req        (ref_sched_req),
    .pwr_sched_cmd        (pwr_sched_cmd),
    .pwr_sched_yield      (pwr_sched_yield),
    .sched_pwr_ready      (sched_pwr_ready),
    .bank_sched_powerdown (bank_sched_powerdown),
    .host_sched_wake      (host_sched_wake),
    .seq_sched_cmd        (seq_sched_cmd),
    .sched_seq_ready      (sched_seq_ready),
    .init_sched_cmd       (init_sched_cmd),
    .sched_init_ready     (sched_init_ready),
    .seq_sched_quiesce    (seq_sched_quiesce),
    .init_sched_quiesce   (init_sched_quiesce),
    .pwr_sched_quiesce    (pwr_sched_quiesce),
    .sched_all_quiesced   (sched_all_quiesced),
    .sched_pwr_idle       (sched_pwr_idle),
    .sched_all_cmd        (sched_all_cmd)
  );

  // Geometry of the column command
  lmc_col_cmd_t           col;
  logic                   merged;
  logic                   half_rate;
  logic [LMC_LAYER_W-1:0] col_index;

  assign col       = sched_all_cmd.col;
  assign merged    = cfg.boot.merged;
  assign half_rate = cfg.timing[cfg.timing_sel].half_rate;
  assign col_index = merged ? LMC_LAYER_W'(col.layer_group) : col.layer;

  // Previous-cycle copies
  logic                      first_q = 1'b1;
  lmc_cfg_t                  cfg_q;
  logic [LMC_LAYERS_MAX-1:0] read_ok_q;
  logic [LMC_LAYERS_MAX-1:0] write_ok_q;
  logic [LMC_LAYERS_MAX-1:0] read_ok_qq;
  logic [LMC_LAYERS_MAX-1:0] write_ok_qq;
  lmc_col_cmd_t              col_q;
  lmc_sched_ent_t [RD_ENTRIES-1:0] rd_ent_q;
  lmc_sched_ent_t [WR_ENTRIES-1:0] wr_ent_q;

  always_ff @(posedge clk) begin
    first_q    <= 1'b0;
    cfg_q      <= cfg;
    read_ok_q  <= rst_n ? slot_sched_rd_ok : '0;
    write_ok_q <= rst_n ? slot_sched_wr_ok : '0;
    read_ok_qq <= rst_n ? read_ok_q : '0;
    write_ok_qq <= rst_n ? write_ok_q : '0;
    col_q      <= rst_n ? col : '0;
    rd_ent_q   <= rst_n ? queue_sched_rd_ent : '0;
    wr_ent_q   <= rst_n ? queue_sched_wr_ent : '0;
  end

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == !first_q);
  end

  // Two layers of two banks, any other configuration held constant
  always_comb begin
    assume (cfg.boot.layers_log2 == 2'd1);
    if (!first_q) begin
      assume (cfg == cfg_q);
    end
  end

  // Queue view: valid entries name a bank of the two layers, layer 0 when
  // merged, and an entry keeps its address and fill flag while it stays valid
  always_comb begin
    for (int unsigned entry = 0; entry < RD_ENTRIES; entry++) begin
      if (queue_sched_rd_ent[entry].valid && rd_ent_q[entry].valid) begin
        assume (queue_sched_rd_ent[entry].bank == rd_ent_q[entry].bank);
        assume (queue_sched_rd_ent[entry].row == rd_ent_q[entry].row);
        assume (queue_sched_rd_ent[entry].col == rd_ent_q[entry].col);
      end
      if (queue_sched_rd_ent[entry].valid) begin
        assume (queue_sched_rd_ent[entry].bank[LMC_BANK_IDX_W-1:LMC_BANK_W+1] == '0);
        assume (queue_sched_rd_ent[entry].bank[LMC_BANK_W-1:1] == '0);
        assume (!merged || (queue_sched_rd_ent[entry].bank[LMC_BANK_W] == 1'b0));
      end
    end
    for (int unsigned entry = 0; entry < WR_ENTRIES; entry++) begin
      if (queue_sched_wr_ent[entry].valid && wr_ent_q[entry].valid) begin
        assume (queue_sched_wr_ent[entry].bank == wr_ent_q[entry].bank);
        assume (queue_sched_wr_ent[entry].row == wr_ent_q[entry].row);
        assume (queue_sched_wr_ent[entry].col == wr_ent_q[entry].col);
        assume (queue_sched_wr_ent[entry].fill == wr_ent_q[entry].fill);
      end
      if (queue_sched_wr_ent[entry].valid) begin
        assume (queue_sched_wr_ent[entry].bank[LMC_BANK_IDX_W-1:LMC_BANK_W+1] == '0);
        assume (queue_sched_wr_ent[entry].bank[LMC_BANK_W-1:1] == '0);
        assume (!merged || (queue_sched_wr_ent[entry].bank[LMC_BANK_W] == 1'b0));
      end
    end
  end

  // Age matrices order every pair of valid entries one way
  always_comb begin
    for (int unsigned entry = 0; entry < RD_ENTRIES; entry++) begin
      assume (!queue_sched_rd_older[entry][entry]);
      for (int unsigned other = 0; other < RD_ENTRIES; other++) begin
        if ((entry != other) && queue_sched_rd_ent[entry].valid && queue_sched_rd_ent[other].valid) begin
          assume (queue_sched_rd_older[entry][other] != queue_sched_rd_older[other][entry]);
        end
      end
    end
    for (int unsigned entry = 0; entry < WR_ENTRIES; entry++) begin
      assume (!queue_sched_wr_older[entry][entry]);
      for (int unsigned other = 0; other < WR_ENTRIES; other++) begin
        if ((entry != other) && queue_sched_wr_ent[entry].valid && queue_sched_wr_ent[other].valid) begin
          assume (queue_sched_wr_older[entry][other] != queue_sched_wr_older[other][entry]);
        end
      end
    end
  end

  // Same-bank matrices match the banks of every pair of valid entries
  always_comb begin
    for (int unsigned entry = 0; entry < RD_ENTRIES; entry++) begin
      for (int unsigned other = 0; other < RD_ENTRIES; other++) begin
        if (queue_sched_rd_ent[entry].valid && queue_sched_rd_ent[other].valid) begin
          assume (queue_sched_rd_same[entry][other] ==
                  (queue_sched_rd_ent[entry].bank == queue_sched_rd_ent[other].bank));
        end
      end
      for (int unsigned other = 0; other < WR_ENTRIES; other++) begin
        if (queue_sched_rd_ent[entry].valid && queue_sched_wr_ent[other].valid) begin
          assume (queue_sched_rw_same[entry][other] ==
                  (queue_sched_rd_ent[entry].bank == queue_sched_wr_ent[other].bank));
        end
      end
    end
    for (int unsigned entry = 0; entry < WR_ENTRIES; entry++) begin
      for (int unsigned other = 0; other < WR_ENTRIES; other++) begin
        if (queue_sched_wr_ent[entry].valid && queue_sched_wr_ent[other].valid) begin
          assume (queue_sched_wr_same[entry][other] ==
                  (queue_sched_wr_ent[entry].bank == queue_sched_wr_ent[other].bank));
        end
      end
    end
  end

  // Column rule that the slot proofs assume
  always_ff @(posedge clk) begin
    if (rst_n && !first_q) begin
      // A column command goes only where the slot engine admitted it two cycles earlier
      assert (!col.valid || (col.write ? write_ok_qq[col_index] : read_ok_qq[col_index]));

      // Back-to-back column commands keep their direction, change layer when
      // independent and are never back to back when merged at half rate
      if (col.valid && col_q.valid) begin
        assert (col.write == col_q.write);
        assert (merged ? !half_rate : (col.layer != col_q.layer));
      end

      // Both shapes are reachable
      cover (col.valid && col_q.valid && !merged);
      cover (col.valid && col_q.valid && merged && col.write);
    end
  end

endmodule

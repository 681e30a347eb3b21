// Data-slot engine checker

module lmc_slot_engine_checker
  import lmc_pkg::*;
(
  input logic                                  clk,
  input logic                                  rst_n,
  input lmc_cfg_t                              cfg,
  input lmc_cmd_issue_t                        sched_all_cmd,
  input logic [LMC_LAYERS_MAX-1:0]             slot_sched_rd_ok,
  input logic [LMC_LAYERS_MAX-1:0]             slot_sched_wr_ok,
  input lmc_wr_line_t                          queue_slot_wline,
  input logic                                  queue_slot_rtag_valid,
  input lmc_beat_t [LMC_LANES-1:0]             slot_phy_wr_beat,
  input logic                                  slot_phy_frame_start,
  input lmc_rd_cpl_t                           slot_all_cpl,
  input lmc_rd_cpl_t                           slot_host_early_cpl,
  input logic [LMC_LANES-1:0][1:0]             write_beat_index,
  input logic [LMC_LANES-1:0][LMC_LAYER_W-1:0] write_beat_layer,
  input logic [LMC_LANES-1:0]                  read_expect,
  input logic [LMC_LANES-1:0][1:0]             read_expect_beat,
  input logic [LMC_LANES-1:0][LMC_LAYER_W-1:0] read_expect_layer,
  input logic [LMC_LANES-1:0]                  read_pins_expect,
  input logic                                  read_done
);

  lmc_timing_t            timing;
  logic [2:0]             beats;
  logic [LMC_LAYER_W-1:0] layer_mask;
  lmc_col_cmd_t           col;
  logic [LMC_LAYER_W-1:0] col_index;

  assign timing     = cfg.timing[cfg.timing_sel];
  assign beats      = timing.half_rate ? 3'd2 : 3'd4;
  assign layer_mask = LMC_LAYER_W'((4'd1 << cfg.boot.layers_log2) - 4'd1);
  assign col        = sched_all_cmd.col;
  assign col_index  = cfg.boot.merged ? LMC_LAYER_W'(col.layer_group) : col.layer;

  // Count frame slots from the frame marker
  logic [2:0] frame_slot_q;
  logic [2:0] frame_slot;
  logic [2:0] pins_slot_q;

  assign frame_slot = slot_phy_frame_start ? 3'd0 : frame_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_slot_q <= '0;
      pins_slot_q  <= '0;
    end else begin
      frame_slot_q <= frame_slot + beats;
      pins_slot_q  <= frame_slot;
    end
  end

  // Check beat indices and slot owners per lane
  logic write_index_clash;
  logic read_index_clash;
  logic write_owner_wrong;
  logic read_owner_wrong;
  logic [LMC_LANES-1:0] read_last_beat;

  always_comb begin
    write_index_clash = 1'b0;
    read_index_clash  = 1'b0;
    write_owner_wrong = 1'b0;
    read_owner_wrong  = 1'b0;
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      read_last_beat[lane] = read_expect[lane] && (read_expect_beat[lane] == 2'd3);
      if (slot_phy_wr_beat[lane].valid
          && (write_beat_layer[lane] != ((frame_slot + 3'(lane)) & layer_mask))) begin
        write_owner_wrong = 1'b1;
      end
      if (read_expect[lane]
          && (read_expect_layer[lane] != ((pins_slot_q + 3'(lane)) & layer_mask))) begin
        read_owner_wrong = 1'b1;
      end
      for (int unsigned other = lane + 1; other < LMC_LANES; other++) begin
        if (slot_phy_wr_beat[lane].valid && slot_phy_wr_beat[other].valid
            && (write_beat_index[lane] == write_beat_index[other])) begin
          write_index_clash = 1'b1;
        end
        if (read_expect[lane] && read_expect[other]
            && (read_expect_beat[lane] == read_expect_beat[other])) begin
          read_index_clash = 1'b1;
        end
      end
    end
  end

  // Track the latest beat of each direction on the bus
  longint unsigned bus_slot_q;
  longint          read_slot_q;
  longint          write_slot_q;
  longint          read_slot_next;
  longint          write_slot_next;
  logic            gap_broken;

  always_comb begin
    read_slot_next  = read_slot_q;
    write_slot_next = write_slot_q;
    gap_broken      = 1'b0;
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      longint slot;
      slot = longint'(bus_slot_q) + longint'(lane);
      if (slot_phy_wr_beat[lane].valid && read_pins_expect[lane]) begin
        gap_broken = 1'b1;
      end
      if (slot_phy_wr_beat[lane].valid) begin
        if ((read_slot_next >= 0) && (slot <= read_slot_next + longint'(timing.gap_rw))) begin
          gap_broken = 1'b1;
        end
        write_slot_next = slot;
      end
      if (read_pins_expect[lane]) begin
        if ((write_slot_next >= 0) && (slot <= write_slot_next + longint'(timing.gap_wr))) begin
          gap_broken = 1'b1;
        end
        read_slot_next = slot;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_slot_q   <= '0;
      read_slot_q  <= -1;
      write_slot_q <= -1;
    end else begin
      bus_slot_q   <= bus_slot_q + longint'(beats);
      read_slot_q  <= read_slot_next;
      write_slot_q <= write_slot_next;
    end
  end

  // Keep the readiness seen two cycles before
  logic [LMC_LAYERS_MAX-1:0] read_ok_p;
  logic [LMC_LAYERS_MAX-1:0] write_ok_p;
  logic [LMC_LAYERS_MAX-1:0] read_ok_q;
  logic [LMC_LAYERS_MAX-1:0] write_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ok_p  <= '0;
      write_ok_p <= '0;
      read_ok_q  <= '0;
      write_ok_q <= '0;
    end else begin
      read_ok_p  <= slot_sched_rd_ok;
      write_ok_p <= slot_sched_wr_ok;
      read_ok_q  <= read_ok_p;
      write_ok_q <= write_ok_p;
    end
  end

  // Properties of the data path
  a_write_index_distinct : assert property (@(posedge clk) disable iff (!rst_n)
    !write_index_clash);

  a_read_index_distinct : assert property (@(posedge clk) disable iff (!rst_n)
    !read_index_clash);

  a_one_completion : assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(read_last_beat) && (read_done == (|read_last_beat))
    && (slot_all_cpl.valid == read_done));

  a_write_owner : assert property (@(posedge clk) disable iff (!rst_n)
    !write_owner_wrong);

  a_read_owner : assert property (@(posedge clk) disable iff (!rst_n)
    !read_owner_wrong);

  a_direction_gap : assert property (@(posedge clk) disable iff (!rst_n)
    !gap_broken);

  // Properties of the neighbours
  a_issue_admitted : assert property (@(posedge clk) disable iff (!rst_n)
    col.valid |-> (col.write ? write_ok_q[col_index] : read_ok_q[col_index]));

  a_latency_supported : assert property (@(posedge clk) disable iff (!rst_n)
    col.valid |-> ((timing.rl >= 6'd2) && (timing.wl >= 6'd4)));

  a_line_follows_write : assert property (@(posedge clk) disable iff (!rst_n)
    (col.valid && col.write) |=> queue_slot_wline.valid);

  a_tag_follows_read : assert property (@(posedge clk) disable iff (!rst_n)
    (col.valid && !col.write) |=> queue_slot_rtag_valid);

  // The early completion is the next cycle's completion, field for field
  lmc_rd_cpl_t early_cpl_q;
  logic        early_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_cpl_q  <= '0;
      early_seen_q <= 1'b0;
    end else begin
      early_cpl_q  <= slot_host_early_cpl;
      early_seen_q <= 1'b1;
    end
  end

  a_early_matches : assert property (@(posedge clk) disable iff (!rst_n)
    early_seen_q |-> (slot_all_cpl.valid == early_cpl_q.valid)
                     && (!slot_all_cpl.valid || (slot_all_cpl == early_cpl_q)));

endmodule

bind lmc_slot_engine lmc_slot_engine_checker u_checker (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .cfg                   (cfg),
  .sched_all_cmd         (sched_all_cmd),
  .slot_sched_rd_ok      (slot_sched_rd_ok),
  .slot_sched_wr_ok      (slot_sched_wr_ok),
  .queue_slot_wline      (queue_slot_wline),
  .queue_slot_rtag_valid (queue_slot_rtag_valid),
  .slot_phy_wr_beat      (slot_phy_wr_beat),
  .slot_phy_frame_start  (slot_phy_frame_start),
  .slot_all_cpl          (slot_all_cpl),
  .slot_host_early_cpl   (slot_host_early_cpl),
  .write_beat_index      (write_beat_index),
  .write_beat_layer      (write_beat_layer),
  .read_expect           (read_expect),
  .read_expect_beat      (read_expect_beat),
  .read_expect_layer     (read_expect_layer),
  .read_pins_expect      (read_pins_expect),
  .read_done             (read_done)
);

// Data-slot engine

module lmc_slot_engine
  import lmc_pkg::*;
(
  input logic                                    clk,
  input logic                                    rst_n,
  input lmc_cfg_t                                cfg,
  input logic                                    regs_init_start,
  input lmc_cmd_issue_t                          sched_all_cmd,
  input logic [LMC_BANKS_MAX-1:0][LMC_ROW_W-1:0] bank_all_open_row,
  output logic [LMC_LAYERS_MAX-1:0]              slot_sched_rd_ok,
  output logic [LMC_LAYERS_MAX-1:0]              slot_sched_wr_ok,
  input lmc_wr_line_t                            queue_slot_wline,
  input logic                                    queue_slot_rtag_valid,
  input lmc_ret_tag_t                            queue_slot_rtag,
  output lmc_beat_t [LMC_LANES-1:0]              slot_phy_wr_beat,
  input lmc_beat_t [LMC_LANES-1:0]               phy_slot_rd_beat,
  output logic                                   slot_phy_frame_start,
  output lmc_rd_cpl_t                            slot_all_cpl,
  output lmc_rd_cpl_t                            slot_host_early_cpl,
  output logic                                   slot_host_early_next_valid,
  output lmc_ret_tag_t                           slot_host_early_next_tag,
  output lmc_dram_addr_t                         slot_scrub_addr,
  output lmc_err_event_t                         slot_regs_err,
  output logic [LMC_LAYERS_MAX-1:0][2:0]         slot_regs_data_slots,
  output logic [2:0]                             slot_regs_total_slots
);

  localparam int unsigned DIST_W = 10;
  localparam int unsigned CYCLE_W = 6;
  localparam int unsigned SLOT_W = 5;

  // Distances below this lie further back than any gap can reach
  localparam logic signed [DIST_W-1:0] DIST_FLOOR = -16;

  typedef logic signed [DIST_W-1:0] dist_t;

  // Active timing set and slot geometry
  lmc_timing_t            timing;
  logic [1:0]             beats_log2;
  logic [2:0]             beats;
  logic [1:0]             beat_mask;
  logic [1:0]             layers_log2;
  logic [LMC_LAYER_W-1:0] layer_mask;
  logic [1:0]             step_log2;
  logic [1:0]             frame_log2;
  logic [1:0]             frame_mask;
  logic                   merged;

  assign timing      = cfg.timing[cfg.timing_sel];
  assign merged      = cfg.boot.merged;
  assign beats_log2  = timing.half_rate ? 2'd1 : 2'd2;
  assign beats       = 3'(1 << beats_log2);
  assign beat_mask   = 2'(beats - 3'd1);
  assign layers_log2 = cfg.boot.layers_log2;
  assign layer_mask  = LMC_LAYER_W'((4'd1 << layers_log2) - 4'd1);
  assign step_log2   = merged ? 2'd0 : layers_log2;
  assign frame_log2  = ((layers_log2 > 2'd2) ? layers_log2 : 2'd2) - beats_log2;
  assign frame_mask  = 2'((3'd1 << frame_log2) - 3'd1);

  // Frame counter
  //
  // The per-layer slot order is the round robin of the paper "Simultaneous
  // Multi Layer Access", Section "Cascaded-IO". Frames run from the cycle
  // after initialization starts. A frame restarts in the first cycle that
  // shows a new timing set or layer count, so it is combinational from the
  // active configuration for that one cycle.
  logic                   frame_running_q;
  logic                   frame_sel_q;
  logic [1:0]             frame_layers_q;
  logic                   frame_restart;
  logic [1:0]             frame_cycle_q;
  logic [1:0]             frame_cycle;

  assign frame_restart = (cfg.timing_sel != frame_sel_q) || (layers_log2 != frame_layers_q);
  assign frame_cycle   = frame_restart ? 2'd0 : frame_cycle_q;
  assign slot_phy_frame_start = frame_running_q && (frame_cycle == 2'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_running_q <= 1'b0;
      frame_cycle_q   <= '0;
      frame_sel_q     <= 1'b0;
      frame_layers_q  <= '0;
    end else begin
      if (regs_init_start) begin
        frame_running_q <= 1'b1;
        frame_cycle_q   <= '0;
      end else begin
        frame_cycle_q <= (frame_cycle + 2'd1) & frame_mask;
      end
      frame_sel_q    <= cfg.timing_sel;
      frame_layers_q <= layers_log2;
    end
  end

  // Ring positions shared by both data paths
  logic [CYCLE_W-1:0] cycle_count_q;
  logic [SLOT_W-1:0]  slot_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count_q <= '0;
      slot_base_q   <= '0;
    end else begin
      cycle_count_q <= cycle_count_q + 1'b1;
      slot_base_q   <= slot_base_q + SLOT_W'(beats);
    end
  end

  // Owner of each lane in this cycle
  logic [LMC_LANES-1:0][LMC_LAYER_W-1:0] lane_owner;

  always_comb begin
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      if (lane < 32'(beats)) begin
        lane_owner[lane] = LMC_LAYER_W'(({2'b00, frame_cycle} << beats_log2) + 4'(lane)) & layer_mask;
      end else begin
        lane_owner[lane] = '0;
      end
    end
  end

  // Last beat of the column command in this cycle
  lmc_col_cmd_t col;
  logic         col_read;
  logic         col_write;
  logic [5:0]   col_latency;
  logic [1:0]   col_lane;
  dist_t        col_last;

  assign col         = sched_all_cmd.col;
  assign col_read    = col.valid && !col.write;
  assign col_write   = col.valid && col.write;
  assign col_latency = col.write ? timing.wl : timing.rl;
  assign col_lane    = merged ? 2'd0 : (col.layer[1:0] & beat_mask);
  assign col_last    = (dist_t'(col_latency) <<< beats_log2) + dist_t'(col_lane)
                     + (dist_t'(3) <<< step_log2);

  // Move a latest-beat distance on by one cycle
  function automatic dist_t advance(input dist_t last, input logic take, input dist_t candidate,
                                    input logic [2:0] step);
    dist_t latest;
    dist_t moved;
    latest = (take && (candidate > last)) ? candidate : last;
    moved  = latest - dist_t'(step);
    return (moved < DIST_FLOOR) ? DIST_FLOOR : moved;
  endfunction

  // Latest beat per direction and per layer
  dist_t                      read_last_q;
  dist_t                      write_last_q;
  dist_t [LMC_LAYERS_MAX-1:0] layer_last_q;
  dist_t                      read_last_next;
  dist_t                      write_last_next;
  dist_t [LMC_LAYERS_MAX-1:0] layer_last_next;

  always_comb begin
    read_last_next  = advance(read_last_q, col_read, col_last, beats);
    write_last_next = advance(write_last_q, col_write, col_last, beats);
    for (int unsigned layer = 0; layer < LMC_LAYERS_MAX; layer++) begin
      layer_last_next[layer] = advance(layer_last_q[layer],
                                       col.valid && (col.layer == LMC_LAYER_W'(layer)),
                                       col_last, beats);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_last_q  <= DIST_FLOOR;
      write_last_q <= DIST_FLOOR;
      layer_last_q <= {LMC_LAYERS_MAX{DIST_FLOOR}};
    end else begin
      read_last_q  <= read_last_next;
      write_last_q <= write_last_next;
      layer_last_q <= layer_last_next;
    end
  end

  // Admission for a command issued two cycles ahead
  //
  // Distances are taken from lane 0 of the next cycle and include the
  // command issued in this one. A burst must start beyond the gap after the other direction's
  // latest beat, and in the independent organization after its own layer's
  // latest beat.
  logic [1:0]                read_land_cycle;
  logic [1:0]                write_land_cycle;
  dist_t                     read_first_base;
  dist_t                     write_first_base;
  dist_t                     read_after_write;
  dist_t                     write_after_read;
  logic                      read_room;
  logic [LMC_LAYERS_MAX-1:0] read_ok;
  logic [LMC_LAYERS_MAX-1:0] write_ok;
  logic [LMC_LAYERS_MAX-1:0] read_present;
  logic [LMC_LAYERS_MAX-1:0] write_present;
  dist_t [LMC_LAYERS_MAX-1:0] read_first;
  dist_t [LMC_LAYERS_MAX-1:0] write_first;
  logic [LMC_LAYERS_MAX-1:0][1:0] layer_lane;

  assign read_land_cycle  = (frame_cycle + 2'd2 + timing.rl[1:0]) & frame_mask;
  assign write_land_cycle = (frame_cycle + 2'd2 + timing.wl[1:0]) & frame_mask;
  assign read_first_base  = (dist_t'(timing.rl) + dist_t'(1)) <<< beats_log2;
  assign write_first_base = (dist_t'(timing.wl) + dist_t'(1)) <<< beats_log2;
  assign read_after_write = write_last_next + dist_t'(timing.gap_wr);
  assign write_after_read = read_last_next + dist_t'(timing.gap_rw);

  // Find where each layer, or layer group when merged, would land
  always_comb begin
    for (int unsigned layer = 0; layer < LMC_LAYERS_MAX; layer++) begin
      layer_lane[layer] = 2'(layer) & beat_mask;
      if (merged) begin
        read_present[layer]  = ((layer == 0) || ((layer == 1) && (layers_log2 == 2'd3)))
                             && (({2'b00, read_land_cycle} << beats_log2) == 4'(layer << 2));
        write_present[layer] = ((layer == 0) || ((layer == 1) && (layers_log2 == 2'd3)))
                             && (({2'b00, write_land_cycle} << beats_log2) == 4'(layer << 2));
        read_first[layer]    = read_first_base;
        write_first[layer]   = write_first_base;
      end else begin
        read_present[layer]  = ((LMC_LAYER_W'(layer) & ~layer_mask) == '0)
                             && ((layers_log2 <= beats_log2)
                                 || (2'(layer >> beats_log2) == read_land_cycle));
        write_present[layer] = ((LMC_LAYER_W'(layer) & ~layer_mask) == '0)
                             && ((layers_log2 <= beats_log2)
                                 || (2'(layer >> beats_log2) == write_land_cycle));
        read_first[layer]    = read_first_base + dist_t'(layer_lane[layer]);
        write_first[layer]   = write_first_base + dist_t'(layer_lane[layer]);
      end
    end
  end

  // Check the gaps and the layer's own slots
  logic frame_steady;

  assign frame_steady = frame_running_q && !regs_init_start;

  always_comb begin
    for (int unsigned layer = 0; layer < LMC_LAYERS_MAX; layer++) begin
      read_ok[layer]  = frame_steady && read_present[layer] && read_room
                      && (read_first[layer] > read_after_write)
                      && (merged || (read_first[layer] > layer_last_next[layer]));
      write_ok[layer] = frame_steady && write_present[layer]
                      && (write_first[layer] > write_after_read)
                      && (merged || (write_first[layer] > layer_last_next[layer]));
    end
  end

  assign slot_sched_rd_ok = read_ok;
  assign slot_sched_wr_ok = write_ok;

  // Beat owners for the bound checker, unused by the logic
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LMC_LANES-1:0][1:0]             write_beat_index;
  logic [LMC_LANES-1:0][LMC_LAYER_W-1:0] write_beat_layer;
  logic [LMC_LANES-1:0]                  read_expect;
  logic [LMC_LANES-1:0][1:0]             read_expect_beat;
  logic [LMC_LANES-1:0][LMC_LAYER_W-1:0] read_expect_layer;
  logic [LMC_LANES-1:0]                  read_pins_expect;
  logic                                  read_done;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write data path

  lmc_slot_write u_write (
    .clk              (clk),
    .rst_n            (rst_n),
    .sched_all_cmd    (sched_all_cmd),
    .queue_slot_wline (queue_slot_wline),
    .write_latency    (timing.wl),
    .beats_log2       (beats_log2),
    .step_log2        (step_log2),
    .layer_mask       (layer_mask),
    .merged           (merged),
    .cycle_count      (cycle_count_q),
    .slot_base        (slot_base_q),
    .slot_phy_wr_beat (slot_phy_wr_beat),
    .write_beat_index (write_beat_index),
    .write_beat_layer (write_beat_layer)
  );

  // Owners of the lanes now in the capture register
  //
  // No lane is in use while frames do not run, and lanes 2 and 3 are ignored
  // at half rate.
  logic [LMC_LANES-1:0][LMC_LAYER_W-1:0] capture_owner_q;
  logic [LMC_LANES-1:0]                  capture_write_q;
  logic [LMC_LANES-1:0]                  capture_read_q;
  logic [2:0]                            capture_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_owner_q <= '0;
      capture_write_q <= '0;
      capture_read_q  <= '0;
      capture_beats_q <= '0;
    end else begin
      capture_owner_q <= lane_owner;
      for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
        capture_write_q[lane] <= slot_phy_wr_beat[lane].valid;
        capture_read_q[lane]  <= phy_slot_rd_beat[lane].valid;
      end
      capture_beats_q <= frame_running_q ? beats : 3'd0;
    end
  end

  // Read data path

  lmc_slot_read u_read (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .sched_all_cmd              (sched_all_cmd),
    .bank_all_open_row          (bank_all_open_row),
    .queue_slot_rtag_valid      (queue_slot_rtag_valid),
    .queue_slot_rtag            (queue_slot_rtag),
    .phy_slot_rd_beat           (phy_slot_rd_beat),
    .read_latency               (timing.rl),
    .beats_log2                 (beats_log2),
    .step_log2                  (step_log2),
    .layer_mask                 (layer_mask),
    .merged                     (merged),
    .cycle_count                (cycle_count_q),
    .slot_base                  (slot_base_q),
    .capture_owner              (capture_owner_q),
    .capture_beats              (capture_beats_q),
    .read_room                  (read_room),
    .slot_all_cpl               (slot_all_cpl),
    .slot_host_early_cpl        (slot_host_early_cpl),
    .slot_host_early_next_valid (slot_host_early_next_valid),
    .slot_host_early_next_tag   (slot_host_early_next_tag),
    .slot_scrub_addr            (slot_scrub_addr),
    .slot_regs_err              (slot_regs_err),
    .read_expect                (read_expect),
    .read_expect_beat           (read_expect_beat),
    .read_expect_layer          (read_expect_layer),
    .read_pins_expect           (read_pins_expect),
    .read_done                  (read_done)
  );

  // Count the data beats of the bus cycle now captured
  logic [LMC_LAYERS_MAX-1:0][2:0] data_slots;

  always_comb begin
    data_slots = '0;
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      if ((lane < 32'(capture_beats_q))
          && (capture_write_q[lane] || capture_read_q[lane])) begin
        data_slots[capture_owner_q[lane]] = data_slots[capture_owner_q[lane]] + 3'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_regs_data_slots  <= '0;
      slot_regs_total_slots <= '0;
    end else begin
      slot_regs_data_slots  <= data_slots;
      slot_regs_total_slots <= capture_beats_q;
    end
  end

endmodule

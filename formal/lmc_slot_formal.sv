// Slot exclusivity proof harness

module lmc_slot_formal
  import lmc_pkg::*;
#(
  parameter logic       MERGED        = 1'b0,
  parameter logic       HALF_RATE     = 1'b0,
  parameter logic [5:0] READ_LATENCY  = 6'd12,
  parameter logic [5:0] WRITE_LATENCY = 6'd6,
  parameter logic [3:0] GAP_RW        = 4'd2,
  parameter logic [3:0] GAP_WR        = 4'd2,
  parameter logic       PLACEMENT     = 1'b1
) (
  input logic                          clk,
  input logic                          rst_n,
  input lmc_cfg_t                      cfg,
  input logic                          regs_init_start,
  input lmc_cmd_issue_t                sched_all_cmd,
  input lmc_wr_line_t                  queue_slot_wline,
  input logic                          queue_slot_rtag_valid,
  input lmc_ret_tag_t                  queue_slot_rtag,
  input lmc_beat_t [LMC_LANES-1:0]     phy_slot_rd_beat
);

  localparam int unsigned LATENCY_MAX = (READ_LATENCY > WRITE_LATENCY) ? READ_LATENCY : WRITE_LATENCY;
  localparam int unsigned SPAN_MAX = 3;
  localparam int unsigned HISTORY = LATENCY_MAX + SPAN_MAX;
  localparam int unsigned AGE_W = 5;
  localparam logic [AGE_W-1:0] AGE_NONE = '1;

  typedef struct packed {
    logic valid;
    logic write;
    logic layer;
  } issued_t;

  typedef struct packed {
    logic       valid;
    logic [1:0] beat;
    logic       layer;
  } lane_use_t;

  logic [LMC_LAYERS_MAX-1:0]             slot_sched_rd_ok;
  logic [LMC_LAYERS_MAX-1:0]             slot_sched_wr_ok;
  lmc_beat_t [LMC_LANES-1:0]             slot_phy_wr_beat;
  logic                                  slot_phy_frame_start;
  lmc_rd_cpl_t                           slot_all_cpl;
  lmc_err_event_t                        slot_regs_err;
  logic [LMC_LAYERS_MAX-1:0][2:0]        slot_regs_data_slots;
  logic [2:0]                            slot_regs_total_slots;

  lmc_slot_engine dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cfg                   (cfg),
    .regs_init_start       (regs_init_start),
    .sched_all_cmd         (sched_all_cmd),
    .bank_all_open_row     ('0),
    .slot_sched_rd_ok      (slot_sched_rd_ok),
    .slot_sched_wr_ok      (slot_sched_wr_ok),
    .queue_slot_wline      (queue_slot_wline),
    .queue_slot_rtag_valid (queue_slot_rtag_valid),
    .queue_slot_rtag       (queue_slot_rtag),
    .slot_phy_wr_beat      (slot_phy_wr_beat),
    .phy_slot_rd_beat      (phy_slot_rd_beat),
    .slot_phy_frame_start  (slot_phy_frame_start),
    .slot_all_cpl          (slot_all_cpl),
    .slot_regs_err         (slot_regs_err),
    .slot_regs_data_slots  (slot_regs_data_slots),
    .slot_regs_total_slots (slot_regs_total_slots)
  );

  // Active set and geometry at two layers
  lmc_timing_t            timing;
  lmc_col_cmd_t           col;
  logic                   merged;
  logic                   half_rate;
  logic [2:0]             beats;
  logic [LMC_LAYER_W-1:0] col_index;

  assign timing    = cfg.timing[cfg.timing_sel];
  assign col       = sched_all_cmd.col;
  assign merged    = MERGED;
  assign half_rate = HALF_RATE;
  assign beats     = half_rate ? 3'd2 : 3'd4;
  assign col_index = merged ? LMC_LAYER_W'(col.layer_group) : col.layer;

  // Previous-cycle copies for the input rules
  logic                      first_q = 1'b1;
  logic                      started_q;
  logic [LMC_LAYERS_MAX-1:0] read_ok_q;
  logic [LMC_LAYERS_MAX-1:0] write_ok_q;
  logic [LMC_LAYERS_MAX-1:0] read_ok_qq;
  logic [LMC_LAYERS_MAX-1:0] write_ok_qq;
  logic                      read_issued_q;
  logic                      write_issued_q;
  lmc_col_cmd_t              col_q;
  logic                      timing_sel_q;

  always_ff @(posedge clk) begin
    first_q        <= 1'b0;
    started_q      <= (started_q || regs_init_start) && rst_n;
    read_ok_q      <= rst_n ? slot_sched_rd_ok : '0;
    write_ok_q     <= rst_n ? slot_sched_wr_ok : '0;
    read_ok_qq <= rst_n ? read_ok_q : '0;
    write_ok_qq <= rst_n ? write_ok_q : '0;
    read_issued_q  <= col.valid && !col.write;
    write_issued_q <= col.valid && col.write;
    col_q          <= rst_n ? col : '0;
    timing_sel_q   <= cfg.timing_sel;
  end

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == !first_q);
  end

  // Two layers and one active timing set, as the parameters give them
  always_comb begin
    assume (cfg.boot.layers_log2 == 2'd1);
    assume (cfg.boot.merged == MERGED);
    assume (timing.half_rate == HALF_RATE);
    assume ((timing.rl == READ_LATENCY) && (timing.wl == WRITE_LATENCY));
    assume ((timing.gap_rw == GAP_RW) && (timing.gap_wr == GAP_WR));
    if (!first_q) begin
      assume (cfg.timing_sel == timing_sel_q);
    end
  end

  // Scheduler and queue rules
  //
  // Initialization starts once. A column command goes only to a layer, or
  // merged group, that the slot engine admitted two cycles before. That
  // admission does not count the command of the cycle in between, so the
  // scheduler keeps the direction after a column command and moves to the
  // other layer, or waits a cycle in merged half-rate operation. The queue
  // answers every command with a line or a tag in the next cycle.
  always_comb begin
    if (started_q) begin
      assume (!regs_init_start);
    end
    if (col.valid) begin
      assume (col.write ? write_ok_qq[col_index] : read_ok_qq[col_index]);
    end
    if (col.valid && col_q.valid) begin
      assume (col.write == col_q.write);
      assume (merged ? !half_rate : (col.layer != col_q.layer));
    end
    if (!first_q) begin
      assume (queue_slot_wline.valid == write_issued_q);
      assume (queue_slot_rtag_valid == read_issued_q);
    end
  end

  // Reference placement
  //
  // Every burst is rebuilt from the command history with the slot rules of
  // the specification, independently of the engine's calendars.
  issued_t [HISTORY:1] issued_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      issued_q[1] <= '{valid: col.valid, write: col.write, layer: col.layer[0]};
      for (int unsigned age = 2; age <= HISTORY; age++) begin
        issued_q[age] <= issued_q[age-1];
      end
    end
  end

  // Track the frame from the cycle after initialization starts
  logic frame_running_q;
  logic frame_cycle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_running_q <= 1'b0;
      frame_cycle_q   <= 1'b0;
    end else if (regs_init_start) begin
      frame_running_q <= 1'b1;
      frame_cycle_q   <= 1'b0;
    end else begin
      frame_cycle_q <= half_rate ? !frame_cycle_q : 1'b0;
    end
  end

  // Expected use of every lane of this cycle
  lane_use_t [LMC_LANES-1:0] ref_read;
  lane_use_t [LMC_LANES-1:0] ref_write;
  logic [LMC_LANES-1:0][2:0] ref_claims;
  logic [LMC_LANES-1:0]      ref_owner;

  always_comb begin
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      ref_read[lane]   = '0;
      ref_write[lane]  = '0;
      ref_claims[lane] = '0;
      ref_owner[lane]  = 1'((32'(frame_cycle_q) * 32'(beats) + lane) % 2);
      for (int unsigned span = 0; span <= SPAN_MAX; span++) begin
        for (int unsigned dir = 0; dir < 2; dir++) begin
          issued_t burst;
          int      offset;
          burst = issued_q[32'(dir ? WRITE_LATENCY : READ_LATENCY) + span];
          offset = int'(span * 32'(beats) + lane) - int'(merged ? 1'b0 : burst.layer);
          if ((lane < 32'(beats)) && burst.valid && (burst.write == dir[0])) begin
            for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
              if (offset == int'(merged ? beat : 2 * beat)) begin
                ref_claims[lane] = ref_claims[lane] + 3'd1;
                if (dir[0]) begin
                  ref_write[lane] = '{valid: 1'b1, beat: 2'(beat),
                                      layer: merged ? 1'(beat % 2) : burst.layer};
                end else begin
                  ref_read[lane] = '{valid: 1'b1, beat: 2'(beat),
                                     layer: merged ? 1'(beat % 2) : burst.layer};
                end
              end
            end
          end
        end
      end
    end
  end

  lane_use_t [LMC_LANES-1:0] ref_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_read_q <= '0;
    end else begin
      ref_read_q <= ref_read;
    end
  end

  // Direction gaps on the driven and expected lanes, in bus slots
  logic [AGE_W-1:0] read_age_q;
  logic [AGE_W-1:0] write_age_q;
  logic [AGE_W-1:0] read_age;
  logic [AGE_W-1:0] write_age;
  logic             gap_broken;
  logic             gap_tight_rw;
  logic             write_after_read;
  logic             read_after_write;
  logic             lanes_full;

  always_comb begin
    read_age         = read_age_q;
    write_age        = write_age_q;
    gap_broken       = 1'b0;
    gap_tight_rw     = 1'b0;
    write_after_read = 1'b0;
    read_after_write = 1'b0;
    lanes_full       = 1'b1;
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      if (lane < 32'(beats)) begin
        if (ref_write[lane].valid && (read_age <= AGE_W'(GAP_RW))) begin
          gap_broken = 1'b1;
        end
        if (ref_read[lane].valid && (write_age <= AGE_W'(GAP_WR))) begin
          gap_broken = 1'b1;
        end
        gap_tight_rw     |= ref_write[lane].valid && (read_age == AGE_W'(GAP_RW) + 1'b1);
        write_after_read |= ref_write[lane].valid && (read_age != AGE_NONE);
        read_after_write |= ref_read[lane].valid && (write_age != AGE_NONE);
        lanes_full       &= ref_write[lane].valid || ref_read[lane].valid;
        read_age  = ref_read[lane].valid ? '0 : read_age;
        write_age = ref_write[lane].valid ? '0 : write_age;
        read_age  = (read_age == AGE_NONE) ? AGE_NONE : read_age + 1'b1;
        write_age = (write_age == AGE_NONE) ? AGE_NONE : write_age + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_age_q  <= AGE_NONE;
      write_age_q <= AGE_NONE;
    end else begin
      read_age_q  <= read_age;
      write_age_q <= write_age;
    end
  end

  // Slot properties
  always_ff @(posedge clk) begin
    if (rst_n && !first_q) begin
      for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
        // At most one burst claims each lane cycle, whatever its direction
        assert (ref_claims[lane] <= 3'd1);

        // Write lanes driven exactly where the reference places beats
        if (PLACEMENT) begin
          assert (slot_phy_wr_beat[lane].valid == ref_write[lane].valid);
          assert (!ref_write[lane].valid
                  || ((dut.write_beat_index[lane] == ref_write[lane].beat)
                      && (dut.write_beat_layer[lane] == LMC_LAYER_W'(ref_write[lane].layer))));
        end
        assert (!ref_write[lane].valid || (ref_write[lane].layer == ref_owner[lane]));

        // Read beats expected exactly where the reference places them
        if (PLACEMENT) begin
          assert (dut.read_pins_expect[lane] == ref_read[lane].valid);
          assert (dut.read_expect[lane] == ref_read_q[lane].valid);
          assert (!ref_read_q[lane].valid
                  || ((dut.read_expect_beat[lane] == ref_read_q[lane].beat)
                      && (dut.read_expect_layer[lane] == LMC_LAYER_W'(ref_read_q[lane].layer))));
        end
        assert (!ref_read[lane].valid || (ref_read[lane].layer == ref_owner[lane]));
      end

      assert (!gap_broken);

      // Merged bursts start in slot 0 of a frame
      assert (!(merged && col.valid) || !half_rate
              || (frame_cycle_q == (col.write ? WRITE_LATENCY[0] : READ_LATENCY[0])));

      // Frame marker in frame cycle 0 only
      assert (slot_phy_frame_start == (frame_running_q && !frame_cycle_q));

      // Interesting states are reachable
      cover (write_after_read);
      cover (read_after_write);
      cover (lanes_full);

      // Merged bursts fill whole frames, so only independent layers can
      // turn the bus around at exactly the minimum gap
      if (!MERGED) begin
        cover (gap_tight_rw);
      end

      // Column commands back to back, or in every frame at merged half rate
      if (MERGED && HALF_RATE) begin
        cover (col.valid && issued_q[2].valid);
      end else begin
        cover (col.valid && col_q.valid);
      end
    end
  end

endmodule

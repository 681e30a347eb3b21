// Read beat capture and reassembly

module lmc_slot_read
  import lmc_pkg::*;
(
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  lmc_cmd_issue_t                          sched_all_cmd,
  input  logic [LMC_BANKS_MAX-1:0][LMC_ROW_W-1:0] bank_all_open_row,
  input  logic                                    queue_slot_rtag_valid,
  input  lmc_ret_tag_t                            queue_slot_rtag,
  input  lmc_beat_t [LMC_LANES-1:0]               phy_slot_rd_beat,
  input  logic [5:0]                              read_latency,
  input  logic [1:0]                              beats_log2,
  input  logic [1:0]                              step_log2,
  input  logic [LMC_LAYER_W-1:0]                  layer_mask,
  input  logic                                    merged,
  input  logic [5:0]                              cycle_count,
  input  logic [4:0]                              slot_base,
  input  logic [LMC_LANES-1:0][LMC_LAYER_W-1:0]   capture_owner,
  input  logic [2:0]                              capture_beats,
  output logic                                    read_room,
  output lmc_rd_cpl_t                             slot_all_cpl,
  output lmc_rd_cpl_t                             slot_host_early_cpl,
  output logic                                    slot_host_early_next_valid,
  output lmc_ret_tag_t                            slot_host_early_next_tag,
  output lmc_dram_addr_t                          slot_scrub_addr,
  output lmc_err_event_t                          slot_regs_err,
  output logic [LMC_LANES-1:0]                    read_expect,
  output logic [LMC_LANES-1:0][1:0]               read_expect_beat,
  output logic [LMC_LANES-1:0][LMC_LAYER_W-1:0]   read_expect_layer,
  output logic [LMC_LANES-1:0]                    read_pins_expect,
  output logic                                    read_done
);

  localparam int unsigned TRACK = 32;
  localparam int unsigned TRACK_W = 5;
  localparam int unsigned DUE_DEPTH = 64;
  localparam int unsigned DUE_W = 6;
  localparam int unsigned CAL_DEPTH = 32;
  localparam int unsigned CAL_W = 5;
  localparam int unsigned HELD_BEATS = LMC_BEATS - 1;

  typedef struct packed {
    logic                   expect_beat;
    logic [1:0]             beat;
    logic [TRACK_W-1:0]     id;
    logic [LMC_LAYER_W-1:0] layer;
  } expect_t;

  typedef struct packed {
    logic                           missing;
    logic [LMC_BEAT_WORDS-1:0]      corrected;
    logic [LMC_BEAT_WORDS-1:0]      uncorrectable;
    logic [LMC_BEAT_WORDS-1:0]      poisoned;
    logic [LMC_BEAT_BITS-1:0]       data;
  } lane_beat_t;

  // Treat a missing beat as two uncorrectable zero words
  function automatic lane_beat_t lane_mark(input logic missing,
                                           input logic [LMC_BEAT_WORDS-1:0] corrected,
                                           input logic [LMC_BEAT_WORDS-1:0] uncorrectable,
                                           input logic [LMC_BEAT_WORDS-1:0] poisoned,
                                           input logic [LMC_BEAT_BITS-1:0] data);
    lane_beat_t beat;
    beat.missing       = missing;
    beat.corrected     = missing ? '0 : corrected;
    beat.uncorrectable = missing ? '1 : uncorrectable;
    beat.poisoned      = missing ? '0 : poisoned;
    beat.data          = missing ? '0 : data;
    return beat;
  endfunction

  // Assemble a completed line from its four beats
  function automatic lmc_rd_cpl_t line_cpl(input logic valid, input lmc_ret_tag_t tag,
                                           input lane_beat_t [LMC_BEATS-1:0] line);
    lmc_rd_cpl_t cpl;
    cpl       = '0;
    cpl.valid = valid;
    cpl.tag   = tag;
    for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
      cpl.corrected[2*beat+:2]     = line[beat].corrected;
      cpl.uncorrectable[2*beat+:2] = line[beat].uncorrectable;
      cpl.poisoned[2*beat+:2]      = line[beat].poisoned;
      cpl.phy_error                = cpl.phy_error | line[beat].missing;
      cpl.data[beat*LMC_BEAT_BITS+:LMC_BEAT_BITS] = line[beat].data;
    end
    return cpl;
  endfunction

  logic [2:0] beats;

  assign beats = 3'(1 << beats_log2);

  // Burst records
  //
  // Bursts complete in issue order because every read has the same latency,
  // but each beat finds its record through the id kept in the calendar.
  lmc_col_cmd_t         col;
  logic                 issue;
  logic [TRACK_W-1:0]   alloc_id_q;
  logic [TRACK_W:0]     in_flight_q;
  logic [TRACK_W:0]     in_flight_next;
  logic                 tag_pending_q;
  logic [TRACK_W-1:0]   tag_id_q;
  lmc_dram_addr_t       record_addr_q [TRACK];
  lmc_ret_tag_t         record_tag_q  [TRACK];
  lmc_dram_addr_t       issue_addr;
  logic [LMC_LAYER_W-1:0] issue_bank_layer;

  assign col   = sched_all_cmd.col;
  assign issue = col.valid && !col.write;

  // Look up the open row of the burst's bank
  assign issue_bank_layer      = merged ? '0 : col.layer;
  assign issue_addr.layer      = col.layer;
  assign issue_addr.bank_group = col.bank[LMC_BANK_W-1-:LMC_BG_W];
  assign issue_addr.bank       = col.bank[LMC_BA_W-1:0];
  assign issue_addr.row        = bank_all_open_row[lmc_bank_index(issue_bank_layer, col.bank)];
  assign issue_addr.col        = col.col;

  assign in_flight_next = in_flight_q + (TRACK_W + 1)'(issue) - (TRACK_W + 1)'(read_done);

  // Leave one record for the command that the next readiness does not count
  assign read_room = (in_flight_next <= (TRACK_W + 1)'(TRACK - 2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_id_q    <= '0;
      in_flight_q   <= '0;
      tag_pending_q <= 1'b0;
      tag_id_q      <= '0;
    end else begin
      if (issue) begin
        alloc_id_q <= alloc_id_q + 1'b1;
        tag_id_q   <= alloc_id_q;
      end
      in_flight_q   <= in_flight_next;
      tag_pending_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      record_addr_q[alloc_id_q] <= issue_addr;
    end
    if (tag_pending_q && queue_slot_rtag_valid) begin
      record_tag_q[tag_id_q] <= queue_slot_rtag;
    end
  end

  // Book the cycle before the first beat reaches the pins
  logic [DUE_W-1:0]       issue_due;
  logic                   due_now;
  logic [LMC_LAYER_W-1:0] due_layer;
  logic                   due_group;
  logic [TRACK_W-1:0]     due_id;

  assign issue_due = cycle_count + read_latency - 6'd1;

  lmc_slot_due #(
      .DEPTH    (DUE_DEPTH),
      .PAYLOAD_W(LMC_LAYER_W + 1 + TRACK_W)
  ) u_due (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle_count (cycle_count),
      .book_valid  (issue),
      .book_cycle  (issue_due),
      .book_payload({col.layer, col.layer_group, alloc_id_q}),
      .due_now     (due_now),
      .due_payload ({due_layer, due_group, due_id})
  );

  // Scatter the expected beats into the calendar
  logic [1:0]                        due_lane;
  expect_t [LMC_BEATS-1:0]           due_expect;
  logic [LMC_BEATS-1:0][CAL_W-1:0]   due_slot;

  assign due_lane  = merged ? 2'd0 : (due_layer[1:0] & 2'(beats - 3'd1));

  always_comb begin
    for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
      due_expect[beat].expect_beat = 1'b1;
      due_expect[beat].beat        = 2'(beat);
      due_expect[beat].id          = due_id;
      due_expect[beat].layer       = merged ? (LMC_LAYER_W'({due_group, 2'(beat)}) & layer_mask)
                                          : due_layer;
      due_slot[beat] = slot_base + CAL_W'(beats) + CAL_W'(due_lane) + (CAL_W'(beat) << step_log2);
    end
  end

  // Calendar of expected beats, indexed by bus slot
  logic [CAL_DEPTH-1:0]               cal_valid_q;
  expect_t                            cal_expect_q [CAL_DEPTH];
  logic [LMC_LANES-1:0][CAL_W-1:0]    pins_slot;
  logic [LMC_LANES-1:0]               pins_take;
  expect_t [LMC_LANES-1:0]            pins_expect;

  always_comb begin
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      pins_slot[lane]   = slot_base + CAL_W'(lane);
      pins_take[lane]   = (lane < 32'(beats)) && cal_valid_q[pins_slot[lane]];
      pins_expect[lane] = pins_take[lane] ? cal_expect_q[pins_slot[lane]] : '0;
      read_pins_expect[lane] = pins_take[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_valid_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
        if (pins_take[lane]) begin
          cal_valid_q[pins_slot[lane]] <= 1'b0;
        end
      end
      if (due_now) begin
        for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
          cal_valid_q[due_slot[beat]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (due_now) begin
      for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
        cal_expect_q[due_slot[beat]] <= due_expect[beat];
      end
    end
  end

  // Decode every lane at the pins
  lane_beat_t [LMC_LANES-1:0] pins_beat;

  for (genvar lane = 0; lane < LMC_LANES; lane++) begin : g_pins_lane
    logic [LMC_BEAT_WORDS-1:0][LMC_WORD_BITS-1:0] word_data;
    logic [LMC_BEAT_WORDS-1:0]                    word_corrected;
    logic [LMC_BEAT_WORDS-1:0]                    word_uncorrectable;
    logic [LMC_BEAT_WORDS-1:0]                    word_poisoned;

    for (genvar word = 0; word < LMC_BEAT_WORDS; word++) begin : g_word
      lmc_ecc_dec u_dec (
        .data           (phy_slot_rd_beat[lane].data[word*LMC_WORD_BITS+:LMC_WORD_BITS]),
        .check          (phy_slot_rd_beat[lane].check[word*LMC_CHECK_BITS+:LMC_CHECK_BITS]),
        .data_corrected (word_data[word]),
        .corrected      (word_corrected[word]),
        .uncorrectable  (word_uncorrectable[word]),
        .poisoned       (word_poisoned[word])
      );
    end

    assign pins_beat[lane] = lane_mark(pins_expect[lane].expect_beat && !phy_slot_rd_beat[lane].valid,
                                       word_corrected, word_uncorrectable, word_poisoned, word_data);
  end

  // Capture the decoded lanes
  expect_t [LMC_LANES-1:0]    capture_expect_q;
  logic [LMC_LANES-1:0]       capture_valid_q;
  lane_beat_t [LMC_LANES-1:0] capture_decoded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_expect_q <= '0;
      capture_valid_q  <= '0;
    end else begin
      capture_expect_q <= pins_expect;
      for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
        capture_valid_q[lane] <= phy_slot_rd_beat[lane].valid;
      end
    end
  end

  // Load data only with its valid, to save power on idle lanes
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      if (phy_slot_rd_beat[lane].valid) begin
        capture_decoded_q[lane] <= pins_beat[lane];
      end
    end
  end

  lane_beat_t [LMC_LANES-1:0] lane_beat;
  logic [LMC_LANES-1:0]       lane_spurious;

  always_comb begin
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      lane_beat[lane] = lane_mark(capture_expect_q[lane].expect_beat && !capture_valid_q[lane],
                                  capture_decoded_q[lane].corrected,
                                  capture_decoded_q[lane].uncorrectable,
                                  capture_decoded_q[lane].poisoned, capture_decoded_q[lane].data);
      lane_spurious[lane] = (lane < 32'(capture_beats)) && !capture_expect_q[lane].expect_beat
                          && capture_valid_q[lane];
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      read_expect[lane]       = capture_expect_q[lane].expect_beat;
      read_expect_beat[lane]  = capture_expect_q[lane].beat;
      read_expect_layer[lane] = capture_expect_q[lane].layer;
    end
  end

  // Hold the early beats of each burst
  //
  // Bursts of one layer never overlap in time, and merged bursts never
  // overlap at all, so one set of held beats per layer is enough.
  lane_beat_t held_q [LMC_LAYERS_MAX][HELD_BEATS];

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      if (capture_expect_q[lane].expect_beat && (capture_expect_q[lane].beat != 2'd3)) begin
        held_q[merged ? '0 : capture_expect_q[lane].layer][capture_expect_q[lane].beat]
          <= lane_beat[lane];
      end
    end
  end

  // Complete the burst whose last beat is in the capture register
  logic [LMC_LANES-1:0]   done_lane;
  logic [TRACK_W-1:0]     done_id;
  logic [LMC_LAYER_W-1:0] done_layer;
  lane_beat_t [LMC_BEATS-1:0] line_beat;

  always_comb begin
    done_id    = '0;
    done_layer = '0;
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      done_lane[lane] = capture_expect_q[lane].expect_beat && (capture_expect_q[lane].beat == 2'd3);
      if (done_lane[lane]) begin
        done_id    = done_id | capture_expect_q[lane].id;
        done_layer = done_layer | (merged ? '0 : capture_expect_q[lane].layer);
      end
    end
  end

  assign read_done = |done_lane;

  always_comb begin
    for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
      logic found;
      found           = 1'b0;
      line_beat[beat] = '0;
      for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
        if (capture_expect_q[lane].expect_beat && (capture_expect_q[lane].beat == 2'(beat))
            && (capture_expect_q[lane].id == done_id)) begin
          found           = 1'b1;
          line_beat[beat] = line_beat[beat] | lane_beat[lane];
        end
      end
      if (!found && (beat < HELD_BEATS)) begin
        line_beat[beat] = held_q[done_layer][beat];
      end
    end
  end

  logic [LMC_WORDS-1:0] line_missing;
  logic [LMC_WORDS-1:0] line_corrected;
  logic [LMC_WORDS-1:0] line_uncorrectable;
  logic [LMC_WORDS-1:0] line_poisoned;

  assign slot_all_cpl = line_cpl(read_done, record_tag_q[done_id], line_beat);

  always_comb begin
    for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
      line_missing[2*beat+:2]       = {2{line_beat[beat].missing}};
      line_corrected[2*beat+:2]     = line_beat[beat].corrected;
      line_uncorrectable[2*beat+:2] = line_beat[beat].uncorrectable;
      line_poisoned[2*beat+:2]      = line_beat[beat].poisoned;
    end
  end

  // Find the burst whose last beat reaches the pins in the next cycle
  //
  // The host port looks its tag up a cycle ahead of the early completion. A
  // burst booked in this cycle is not in the calendar yet, so its last beat is
  // taken from the booking when it falls into the next cycle, which happens
  // only in the merged organization at full rate.
  logic [LMC_LANES-1:0][CAL_W-1:0] next_slot;
  logic                            next_due_last;
  logic                            next_done;
  logic [TRACK_W-1:0]              next_id;
  logic [LMC_LAYER_W-1:0]          next_layer;
  expect_t                         next_expect;

  assign next_due_last = due_now && ((32'(due_lane) + (32'd3 << step_log2)) < 32'(beats));

  always_comb begin
    next_done  = next_due_last;
    next_id    = next_due_last ? due_id : '0;
    next_layer = (next_due_last && !merged) ? due_layer : '0;
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      next_slot[lane] = slot_base + CAL_W'(beats) + CAL_W'(lane);
      next_expect     = cal_expect_q[next_slot[lane]];
      if ((lane < 32'(beats)) && cal_valid_q[next_slot[lane]] && next_expect.expect_beat
          && (next_expect.beat == 2'd3)) begin
        next_done  = 1'b1;
        next_id    = next_id | next_expect.id;
        next_layer = next_layer | (merged ? '0 : next_expect.layer);
      end
    end
  end

  // Take the tag from the queue when it arrives in this cycle, at the shortest RL
  assign slot_host_early_next_valid = next_done;
  assign slot_host_early_next_tag   = (tag_pending_q && queue_slot_rtag_valid && (tag_id_q == next_id))
                                      ? queue_slot_rtag : record_tag_q[next_id];

  // Complete the burst whose last beat is at the pins
  //
  // The host port loads its R register from this line, so that RVALID follows
  // the last beat by one cycle. Beats of the cycle before are still in the
  // capture register and not yet held. The same line completes again on
  // slot_all_cpl in the next cycle, for every consumer.
  logic                       early_done_q;
  logic [TRACK_W-1:0]         early_id_q;
  logic [LMC_LAYER_W-1:0]     early_layer_q;
  lmc_ret_tag_t               early_tag_q;
  lane_beat_t [LMC_BEATS-1:0] early_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_done_q <= 1'b0;
    end else begin
      early_done_q <= next_done;
    end
  end

  always_ff @(posedge clk) begin
    if (next_done) begin
      early_id_q    <= next_id;
      early_layer_q <= next_layer;
      early_tag_q   <= slot_host_early_next_tag;
    end
  end

  always_comb begin
    for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
      logic       found_pins;
      logic       found_capture;
      lane_beat_t from_pins;
      lane_beat_t from_capture;
      found_pins    = 1'b0;
      found_capture = 1'b0;
      from_pins     = '0;
      from_capture  = '0;
      for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
        if (pins_expect[lane].expect_beat && (pins_expect[lane].beat == 2'(beat))
            && (pins_expect[lane].id == early_id_q)) begin
          found_pins = 1'b1;
          from_pins  = from_pins | pins_beat[lane];
        end
        if (capture_expect_q[lane].expect_beat && (capture_expect_q[lane].beat == 2'(beat))
            && (capture_expect_q[lane].id == early_id_q)) begin
          found_capture = 1'b1;
          from_capture  = from_capture | lane_beat[lane];
        end
      end
      if (found_pins) begin
        early_beat[beat] = from_pins;
      end else if (found_capture) begin
        early_beat[beat] = from_capture;
      end else if (beat < HELD_BEATS) begin
        early_beat[beat] = held_q[early_layer_q][beat];
      end else begin
        early_beat[beat] = '0;
      end
    end
  end

  assign slot_host_early_cpl = line_cpl(early_done_q, early_tag_q, early_beat);

  // Give the scrubber the address the burst read
  assign slot_scrub_addr = record_addr_q[done_id];

  // Classify the completed line for the error log
  //
  // Scrub reads report their own ECC events, and fill and copy reads carry
  // poison along without logging it, so only PHY errors are logged for those.
  lmc_err_event_t       done_event;
  logic [LMC_WORDS-1:0] done_ue;
  logic [LMC_WORDS-1:0] done_poison;

  assign done_ue     = line_uncorrectable & ~line_poisoned;
  assign done_poison = line_poisoned;

  always_comb begin
    done_event = '0;
    if (read_done) begin
      done_event.addr = record_addr_q[done_id];
      if (|line_missing) begin
        done_event.valid = 1'b1;
        done_event.kind  = LMC_ERR_PHY;
        done_event.words = line_missing;
      end else if (slot_all_cpl.tag.kind != LMC_RET_SCRUB) begin
        if (|done_ue) begin
          done_event.valid = 1'b1;
          done_event.kind  = LMC_ERR_UE;
          done_event.words = done_ue;
        end else if ((slot_all_cpl.tag.kind == LMC_RET_HOST) && (|done_poison)) begin
          done_event.valid = 1'b1;
          done_event.kind  = LMC_ERR_POISON;
          done_event.words = done_poison;
        end else if (|line_corrected) begin
          done_event.valid = 1'b1;
          done_event.kind  = LMC_ERR_CE;
          done_event.words = line_corrected;
        end
      end
    end
  end

  // Queue beats with no owner behind completion events
  //
  // Completion events take the log port first. Up to four beats with no owner
  // can arrive per cycle and one event leaves per free cycle, so the queue only
  // loses events when the PHY keeps sending such beats for several cycles.
  localparam int unsigned SPURIOUS_DEPTH = 8;
  localparam int unsigned SPURIOUS_W = 3;

  logic [LMC_LAYER_W-1:0]                 spurious_layer_q [SPURIOUS_DEPTH];
  logic [SPURIOUS_W-1:0]                  spurious_head_q;
  logic [SPURIOUS_W:0]                    spurious_count_q;
  logic                                   spurious_pop;
  logic [SPURIOUS_W:0]                    spurious_free;
  logic [SPURIOUS_W:0]                    spurious_pushes;
  logic [LMC_LANES-1:0]                   spurious_take;
  logic [LMC_LANES-1:0][SPURIOUS_W-1:0]   spurious_slot;
  lmc_err_event_t                         spurious_event;

  assign spurious_pop  = !done_event.valid && (spurious_count_q != '0);
  assign spurious_free = (SPURIOUS_W + 1)'(SPURIOUS_DEPTH) - spurious_count_q
                       + (SPURIOUS_W + 1)'(spurious_pop);

  // Give each new beat the next free entry
  always_comb begin
    spurious_pushes = '0;
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      spurious_take[lane] = lane_spurious[lane] && (spurious_pushes < spurious_free);
      spurious_slot[lane] = spurious_head_q + SPURIOUS_W'(spurious_count_q)
                          + SPURIOUS_W'(spurious_pushes);
      spurious_pushes     = spurious_pushes + (SPURIOUS_W + 1)'(spurious_take[lane]);
    end
  end

  always_comb begin
    spurious_event            = '0;
    spurious_event.valid      = spurious_pop;
    spurious_event.kind       = spurious_pop ? LMC_ERR_PHY : LMC_ERR_NONE;
    spurious_event.addr.layer = spurious_pop ? spurious_layer_q[spurious_head_q] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spurious_head_q  <= '0;
      spurious_count_q <= '0;
      slot_regs_err    <= '0;
    end else begin
      if (spurious_pop) begin
        spurious_head_q <= spurious_head_q + 1'b1;
      end
      spurious_count_q <= spurious_count_q - (SPURIOUS_W + 1)'(spurious_pop) + spurious_pushes;
      slot_regs_err    <= done_event.valid ? done_event : spurious_event;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      if (spurious_take[lane]) begin
        spurious_layer_q[spurious_slot[lane]] <= capture_owner[lane];
      end
    end
  end

endmodule

// Read records, calendar and line selects

module lmc_slot_read_control
  import lmc_pkg::*;
#(
    localparam int unsigned HELD_BEATS = LMC_BEATS - 1
) (
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  lmc_cmd_issue_t                          sched_all_cmd,
  input  logic [LMC_BANKS_MAX-1:0][LMC_ROW_W-1:0] bank_all_open_row,
  input  logic                                    queue_slot_rtag_valid,
  input  lmc_ret_tag_t                            queue_slot_rtag,
  input  logic [LMC_LANES-1:0]                    phy_slot_rd_beat_valid,
  input  logic [5:0]                              read_latency,
  input  logic [1:0]                              beats_log2,
  input  logic [1:0]                              step_log2,
  input  logic [LMC_LAYER_W-1:0]                  layer_mask,
  input  logic                                    merged,
  input  logic [5:0]                              cycle_count,
  input  logic [4:0]                              slot_base,
  input  logic [LMC_LANES-1:0][LMC_LAYER_W-1:0]   capture_owner,
  input  logic [2:0]                              capture_beats,
  input  lmc_beat_flags_t [LMC_BEATS-1:0]         slice_control_line_flags,
  output logic [LMC_LANES-1:0]                    control_pins_missing,
  output logic [LMC_LANES-1:0]                    control_slice_capture_load,
  output logic [LMC_LAYERS_MAX-1:0][HELD_BEATS-1:0][LMC_LANES-1:0] control_slice_held_write,
  output logic [LMC_BEATS-1:0][LMC_LANES-1:0]     control_slice_line_select,
  output logic [HELD_BEATS-1:0]                   control_slice_line_held,
  output logic [LMC_LAYER_W-1:0]                  control_slice_line_layer,
  output logic [LMC_BEATS-1:0][LMC_LANES-1:0]     control_slice_early_pins_select,
  output logic [LMC_BEATS-1:0][LMC_LANES-1:0]     control_slice_early_capture_select,
  output logic [HELD_BEATS-1:0]                   control_slice_early_held,
  output logic [LMC_LAYER_W-1:0]                  control_slice_early_layer,
  output logic                                    read_room,
  output logic                                    slot_all_cpl_valid,
  output lmc_ret_tag_t                            slot_all_cpl_tag,
  output logic                                    slot_host_early_cpl_valid,
  output lmc_ret_tag_t                            slot_host_early_cpl_tag,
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

  typedef struct packed {
    logic                   expect_beat;
    logic [1:0]             beat;
    logic [TRACK_W-1:0]     id;
    logic [LMC_LAYER_W-1:0] layer;
  } expect_t;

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

  assign due_lane = merged ? 2'd0 : (due_layer[1:0] & 2'(beats - 3'd1));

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

  // Load every expected beat into the capture register of the slices
  //
  // A beat that is expected but has no valid loads the missing-beat marking
  // of the pins, so the slices keep no marking of their own.
  always_comb begin
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      control_pins_missing[lane] = pins_expect[lane].expect_beat && !phy_slot_rd_beat_valid[lane];
      control_slice_capture_load[lane] = phy_slot_rd_beat_valid[lane]
                                       || pins_expect[lane].expect_beat;
    end
  end

  // Capture what the lanes were expected to carry
  expect_t [LMC_LANES-1:0] capture_expect_q;
  logic [LMC_LANES-1:0]    capture_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_expect_q <= '0;
      capture_valid_q  <= '0;
    end else begin
      capture_expect_q <= pins_expect;
      capture_valid_q  <= phy_slot_rd_beat_valid;
    end
  end

  logic [LMC_LANES-1:0] lane_spurious;

  always_comb begin
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      lane_spurious[lane] = (lane < 32'(capture_beats)) && !capture_expect_q[lane].expect_beat
                          && capture_valid_q[lane];
      read_expect[lane]       = capture_expect_q[lane].expect_beat;
      read_expect_beat[lane]  = capture_expect_q[lane].beat;
      read_expect_layer[lane] = capture_expect_q[lane].layer;
    end
  end

  // Hold the early beats of each burst
  //
  // Bursts of one layer never overlap in time, and merged bursts never
  // overlap at all, so one set of held beats per layer is enough.
  always_comb begin
    control_slice_held_write = '0;
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      if (capture_expect_q[lane].expect_beat && (capture_expect_q[lane].beat != 2'd3)) begin
        control_slice_held_write[merged ? '0 : capture_expect_q[lane].layer]
                                [capture_expect_q[lane].beat][lane] = 1'b1;
      end
    end
  end

  // Complete the burst whose last beat is in the capture register
  logic [LMC_LANES-1:0]   done_lane;
  logic [TRACK_W-1:0]     done_id;
  logic [LMC_LAYER_W-1:0] done_layer;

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

  // Take each beat of the line from the capture lanes, or else from the held beats
  always_comb begin
    control_slice_line_held = '0;
    for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
      logic found;
      found = 1'b0;
      for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
        control_slice_line_select[beat][lane] = capture_expect_q[lane].expect_beat
            && (capture_expect_q[lane].beat == 2'(beat)) && (capture_expect_q[lane].id == done_id);
        found = found | control_slice_line_select[beat][lane];
      end
      if (!found && (beat < HELD_BEATS)) begin
        control_slice_line_held[beat] = 1'b1;
      end
    end
  end

  assign control_slice_line_layer = done_layer;
  assign slot_all_cpl_valid       = read_done;
  assign slot_all_cpl_tag         = record_tag_q[done_id];

  logic [LMC_WORDS-1:0] line_missing;
  logic [LMC_WORDS-1:0] line_corrected;
  logic [LMC_WORDS-1:0] line_uncorrectable;
  logic [LMC_WORDS-1:0] line_poisoned;

  always_comb begin
    for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
      line_missing[2*beat+:2]       = {2{slice_control_line_flags[beat].missing}};
      line_corrected[2*beat+:2]     = slice_control_line_flags[beat].corrected;
      line_uncorrectable[2*beat+:2] = slice_control_line_flags[beat].uncorrectable;
      line_poisoned[2*beat+:2]      = slice_control_line_flags[beat].poisoned;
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
  logic                   early_done_q;
  logic [TRACK_W-1:0]     early_id_q;
  logic [LMC_LAYER_W-1:0] early_layer_q;
  lmc_ret_tag_t           early_tag_q;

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

  assign slot_host_early_cpl_valid = early_done_q;
  assign slot_host_early_cpl_tag   = early_tag_q;
  assign control_slice_early_layer = early_layer_q;

  // Take each beat from the pins, or else the capture lanes, or else the held beats
  //
  // The slices OR their sources without priority, so a select is cleared
  // here wherever a source ahead of it holds the beat.
  always_comb begin
    control_slice_early_held = '0;
    for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
      logic                 found_pins;
      logic                 found_capture;
      logic [LMC_LANES-1:0] from_pins;
      logic [LMC_LANES-1:0] from_capture;
      found_pins    = 1'b0;
      found_capture = 1'b0;
      for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
        from_pins[lane] = pins_expect[lane].expect_beat && (pins_expect[lane].beat == 2'(beat))
                        && (pins_expect[lane].id == early_id_q);
        from_capture[lane] = capture_expect_q[lane].expect_beat
                           && (capture_expect_q[lane].beat == 2'(beat))
                           && (capture_expect_q[lane].id == early_id_q);
        found_pins    = found_pins | from_pins[lane];
        found_capture = found_capture | from_capture[lane];
      end
      control_slice_early_pins_select[beat]    = from_pins;
      control_slice_early_capture_select[beat] = found_pins ? '0 : from_capture;
      if (!found_pins && !found_capture && (beat < HELD_BEATS)) begin
        control_slice_early_held[beat] = 1'b1;
      end
    end
  end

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
      end else if (slot_all_cpl_tag.kind != LMC_RET_SCRUB) begin
        if (|done_ue) begin
          done_event.valid = 1'b1;
          done_event.kind  = LMC_ERR_UE;
          done_event.words = done_ue;
        end else if ((slot_all_cpl_tag.kind == LMC_RET_HOST) && (|done_poison)) begin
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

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

  localparam int unsigned HELD_BEATS = LMC_BEATS - 1;

  typedef struct packed {
    lmc_beat_flags_t          flags;
    logic [LMC_BEAT_BITS-1:0] data;
  } lane_beat_t;

  localparam int unsigned LANE_BEAT_W = $bits(lane_beat_t);
  localparam int unsigned SLICES = 4;
  localparam int unsigned SLICE_W = (LANE_BEAT_W + SLICES - 1) / SLICES;
  localparam int unsigned SLICED_W = SLICES * SLICE_W;

  // Treat a missing beat as two uncorrectable zero words
  function automatic lane_beat_t lane_mark(
      input logic missing, input logic [LMC_BEAT_WORDS-1:0] corrected,
      input logic [LMC_BEAT_WORDS-1:0] uncorrectable, input logic [LMC_BEAT_WORDS-1:0] poisoned,
      input logic [LMC_BEAT_BITS-1:0] data);
    lane_beat_t beat;
    beat.flags.missing       = missing;
    beat.flags.corrected     = missing ? '0 : corrected;
    beat.flags.uncorrectable = missing ? '1 : uncorrectable;
    beat.flags.poisoned      = missing ? '0 : poisoned;
    beat.data                = missing ? '0 : data;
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
      cpl.corrected[2*beat+:2]     = line[beat].flags.corrected;
      cpl.uncorrectable[2*beat+:2] = line[beat].flags.uncorrectable;
      cpl.poisoned[2*beat+:2]      = line[beat].flags.poisoned;
      cpl.phy_error                = cpl.phy_error | line[beat].flags.missing;
      cpl.data[beat*LMC_BEAT_BITS+:LMC_BEAT_BITS] = line[beat].data;
    end
    return cpl;
  endfunction

  // Records, calendar and the selects of the slices
  logic [LMC_LANES-1:0]                                    pins_valid;
  lmc_beat_flags_t [LMC_BEATS-1:0]                         line_flags;
  logic [LMC_LANES-1:0]                                    pins_missing;
  logic [LMC_LANES-1:0]                                    capture_load;
  logic [LMC_LAYERS_MAX-1:0][HELD_BEATS-1:0][LMC_LANES-1:0] held_write;
  logic [LMC_BEATS-1:0][LMC_LANES-1:0]                     line_select;
  logic [HELD_BEATS-1:0]                                   line_held;
  logic [LMC_LAYER_W-1:0]                                  line_layer;
  logic [LMC_BEATS-1:0][LMC_LANES-1:0]                     early_pins_select;
  logic [LMC_BEATS-1:0][LMC_LANES-1:0]                     early_capture_select;
  logic [HELD_BEATS-1:0]                                   early_held;
  logic [LMC_LAYER_W-1:0]                                  early_layer;
  logic                                                    line_valid;
  lmc_ret_tag_t                                            line_tag;
  logic                                                    early_valid;
  lmc_ret_tag_t                                            early_tag;

  for (genvar lane = 0; lane < LMC_LANES; lane++) begin : g_valid
    assign pins_valid[lane] = phy_slot_rd_beat[lane].valid;
  end

  lmc_slot_read_control u_control (
    .clk                                (clk),
    .rst_n                              (rst_n),
    .sched_all_cmd                      (sched_all_cmd),
    .bank_all_open_row                  (bank_all_open_row),
    .queue_slot_rtag_valid              (queue_slot_rtag_valid),
    .queue_slot_rtag                    (queue_slot_rtag),
    .phy_slot_rd_beat_valid             (pins_valid),
    .read_latency                       (read_latency),
    .beats_log2                         (beats_log2),
    .step_log2                          (step_log2),
    .layer_mask                         (layer_mask),
    .merged                             (merged),
    .cycle_count                        (cycle_count),
    .slot_base                          (slot_base),
    .capture_owner                      (capture_owner),
    .capture_beats                      (capture_beats),
    .slice_control_line_flags           (line_flags),
    .control_pins_missing               (pins_missing),
    .control_slice_capture_load         (capture_load),
    .control_slice_held_write           (held_write),
    .control_slice_line_select          (line_select),
    .control_slice_line_held            (line_held),
    .control_slice_line_layer           (line_layer),
    .control_slice_early_pins_select    (early_pins_select),
    .control_slice_early_capture_select (early_capture_select),
    .control_slice_early_held           (early_held),
    .control_slice_early_layer          (early_layer),
    .read_room                          (read_room),
    .slot_all_cpl_valid                 (line_valid),
    .slot_all_cpl_tag                   (line_tag),
    .slot_host_early_cpl_valid          (early_valid),
    .slot_host_early_cpl_tag            (early_tag),
    .slot_host_early_next_valid         (slot_host_early_next_valid),
    .slot_host_early_next_tag           (slot_host_early_next_tag),
    .slot_scrub_addr                    (slot_scrub_addr),
    .slot_regs_err                      (slot_regs_err),
    .read_expect                        (read_expect),
    .read_expect_beat                   (read_expect_beat),
    .read_expect_layer                  (read_expect_layer),
    .read_pins_expect                   (read_pins_expect),
    .read_done                          (read_done)
  );

  // Decode every lane at the pins
  lane_beat_t [LMC_LANES-1:0]           pins_beat;
  logic [LMC_LANES-1:0][SLICED_W-1:0]   pins_sliced;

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

    assign pins_beat[lane] = lane_mark(pins_missing[lane], word_corrected, word_uncorrectable,
                                       word_poisoned, word_data);
    assign pins_sliced[lane] = SLICED_W'(pins_beat[lane]);
  end

  // Cut the lanes into identical data slices
  //
  // The beat is padded with zeros to a whole number of slices, and the pad
  // bits are dropped again when the lines are put together.
  logic [LMC_BEATS-1:0][SLICED_W-1:0] line_sliced;
  logic [LMC_BEATS-1:0][SLICED_W-1:0] early_sliced;

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    logic [LMC_LANES-1:0][SLICE_W-1:0] slice_beat;
    logic [LMC_BEATS-1:0][SLICE_W-1:0] slice_line;
    logic [LMC_BEATS-1:0][SLICE_W-1:0] slice_early;

    for (genvar lane = 0; lane < LMC_LANES; lane++) begin : g_lane
      assign slice_beat[lane] = pins_sliced[lane][slice*SLICE_W+:SLICE_W];
    end

    lmc_slot_read_slice #(
        .WIDTH(SLICE_W)
    ) u_slice (
      .clk                                (clk),
      .pins_slice_beat                    (slice_beat),
      .control_slice_capture_load         (capture_load),
      .control_slice_held_write           (held_write),
      .control_slice_line_select          (line_select),
      .control_slice_line_held            (line_held),
      .control_slice_line_layer           (line_layer),
      .control_slice_early_pins_select    (early_pins_select),
      .control_slice_early_capture_select (early_capture_select),
      .control_slice_early_held           (early_held),
      .control_slice_early_layer          (early_layer),
      .slice_read_line                    (slice_line),
      .slice_read_early                   (slice_early)
    );

    for (genvar beat = 0; beat < LMC_BEATS; beat++) begin : g_beat
      assign line_sliced[beat][slice*SLICE_W+:SLICE_W]  = slice_line[beat];
      assign early_sliced[beat][slice*SLICE_W+:SLICE_W] = slice_early[beat];
    end
  end

  // Complete the line of the capture register and the early line
  lane_beat_t [LMC_BEATS-1:0] line_beat;
  lane_beat_t [LMC_BEATS-1:0] early_beat;

  for (genvar beat = 0; beat < LMC_BEATS; beat++) begin : g_line
    assign line_beat[beat]  = line_sliced[beat][LANE_BEAT_W-1:0];
    assign early_beat[beat] = early_sliced[beat][LANE_BEAT_W-1:0];
    assign line_flags[beat] = line_beat[beat].flags;
  end

  assign slot_all_cpl        = line_cpl(line_valid, line_tag, line_beat);
  assign slot_host_early_cpl = line_cpl(early_valid, early_tag, early_beat);

endmodule

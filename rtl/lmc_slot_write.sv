// Write beat placement

module lmc_slot_write
  import lmc_pkg::*;
(
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  lmc_cmd_issue_t                        sched_all_cmd,
  input  lmc_wr_line_t                          queue_slot_wline,
  input  logic [5:0]                            write_latency,
  input  logic [1:0]                            beats_log2,
  input  logic [1:0]                            step_log2,
  input  logic [LMC_LAYER_W-1:0]                layer_mask,
  input  logic                                  merged,
  input  logic [5:0]                            cycle_count,
  input  logic [4:0]                            slot_base,
  output lmc_beat_t [LMC_LANES-1:0]             slot_phy_wr_beat,
  output logic [LMC_LANES-1:0][1:0]             write_beat_index,
  output logic [LMC_LANES-1:0][LMC_LAYER_W-1:0] write_beat_layer
);

  localparam int unsigned DUE_DEPTH = 64;
  localparam int unsigned DUE_W = 6;
  localparam int unsigned RING_DEPTH = 32;
  localparam int unsigned RING_W = 5;
  localparam int unsigned CODE_BITS = LMC_WORD_BITS + LMC_CHECK_BITS;

  typedef struct packed {
    logic [LMC_CHECK_BITS-1:0] check;
    logic [LMC_WORD_BITS-1:0]  data;
  } codeword_t;

  typedef struct packed {
    logic [1:0]             index;
    logic [LMC_LAYER_W-1:0] layer;
    lmc_beat_t              beat;
  } placed_beat_t;

  logic [2:0] beats;
  logic [1:0] beat_mask;

  assign beats     = 3'(1 << beats_log2);
  assign beat_mask = 2'(beats - 3'd1);

  // Book the cycle that reads the line out
  //
  // The line leaves the RAM two cycles before its first beat, one cycle for
  // the read and one for placement, so WL must be at least 4.
  lmc_col_cmd_t     col;
  logic             issue;
  logic [DUE_W-1:0] issue_due;

  assign col       = sched_all_cmd.col;
  assign issue     = col.valid && col.write;
  assign issue_due = cycle_count + write_latency - 6'd2;

  logic [LMC_WORDS-1:0]                  due_mask_q  [DUE_DEPTH];
  logic                                  line_pending_q;
  logic [DUE_W-1:0]                      line_due_q;
  logic                                  due_now;
  logic [LMC_LAYER_W-1:0]                due_layer;
  logic                                  due_group;

  lmc_slot_due #(
      .DEPTH    (DUE_DEPTH),
      .PAYLOAD_W(LMC_LAYER_W + 1)
  ) u_due (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle_count (cycle_count),
      .book_valid  (issue),
      .book_cycle  (issue_due),
      .book_payload({col.layer, col.layer_group}),
      .due_now     (due_now),
      .due_payload ({due_layer, due_group})
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_pending_q <= 1'b0;
      line_due_q     <= '0;
    end else begin
      if (issue) begin
        line_due_q <= issue_due;
      end
      line_pending_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (line_pending_q && queue_slot_wline.valid) begin
      due_mask_q[line_due_q] <= queue_slot_wline.word_mask;
    end
  end

  // Encode the line the cycle after issue
  codeword_t [LMC_WORDS-1:0] line_code;
  codeword_t [LMC_WORDS-1:0] place_code;

  for (genvar word = 0; word < LMC_WORDS; word++) begin : g_encode
    assign line_code[word].data = queue_slot_wline.data[word*LMC_WORD_BITS+:LMC_WORD_BITS];

    lmc_ecc_enc u_enc (
      .data   (queue_slot_wline.data[word*LMC_WORD_BITS+:LMC_WORD_BITS]),
      .poison (queue_slot_wline.poison[word]),
      .check  (line_code[word].check)
    );
  end

  // Hold the line until its due cycle
  lmc_ram_1r1w #(
    .WIDTH (LMC_WORDS * CODE_BITS),
    .DEPTH (DUE_DEPTH)
  ) u_line_ram (
    .clk          (clk),
    .write_enable (line_pending_q && queue_slot_wline.valid),
    .write_addr   (line_due_q),
    .write_data   (line_code),
    .read_enable  (due_now),
    .read_addr    (cycle_count),
    .read_data    (place_code)
  );

  // Carry the burst fields beside the RAM read
  logic                   place_valid_q;
  logic [LMC_LAYER_W-1:0] place_layer_q;
  logic                   place_group_q;
  logic [LMC_WORDS-1:0]   place_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_valid_q <= 1'b0;
    end else begin
      place_valid_q <= due_now;
    end
  end

  always_ff @(posedge clk) begin
    if (due_now) begin
      place_layer_q <= due_layer;
      place_group_q <= due_group;
      place_mask_q  <= due_mask_q[cycle_count];
    end
  end

  // Place the four beats from the next cycle on
  placed_beat_t [LMC_BEATS-1:0]            place_beat;
  logic [LMC_BEATS-1:0][RING_W-1:0]        place_offset;
  logic [LMC_BEATS-1:0][RING_W-1:0]        place_slot;
  logic [LMC_BEATS-1:0]                    place_next_cycle;
  logic [LMC_BEATS-1:0]                    place_later;
  logic [1:0]                              place_lane;

  assign place_lane = merged ? 2'd0 : (place_layer_q[1:0] & beat_mask);

  always_comb begin
    for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
      place_beat[beat].index       = 2'(beat);
      place_beat[beat].layer       = merged ? (LMC_LAYER_W'({place_group_q, 2'(beat)}) & layer_mask)
                                            : place_layer_q;
      place_beat[beat].beat.valid  = 1'b1;
      place_beat[beat].beat.mask   = place_mask_q[2*beat+:2];
      place_beat[beat].beat.check  = {place_code[2*beat+1].check, place_code[2*beat].check};
      place_beat[beat].beat.data   = {place_code[2*beat+1].data, place_code[2*beat].data};
      place_offset[beat]     = RING_W'(place_lane) + (RING_W'(beat) << step_log2);
      place_slot[beat]       = slot_base + RING_W'(beats) + place_offset[beat];
      place_next_cycle[beat] = place_valid_q && (place_offset[beat] < RING_W'(beats));
      place_later[beat]      = place_valid_q && !place_next_cycle[beat];
    end
  end

  // Beat ring indexed by bus slot
  //
  // The valid flags stay here and the beats are held in four bit slices, which
  // are laid out on their own. The four beats of a line always land in four
  // different slots and lanes, so every select decoded here for the slices is
  // one-hot or zero, and the slices combine them without priority.
  localparam int unsigned PLACED_W    = $bits(placed_beat_t);
  localparam int unsigned RING_SLICES = 4;
  localparam int unsigned SLICE_W     = PLACED_W / RING_SLICES;

  if (SLICE_W * RING_SLICES != PLACED_W) begin : g_bad_slices
    $error("lmc_slot_write: placed beat does not split into equal ring slices");
  end

  logic [RING_DEPTH-1:0] ring_valid_q;

  // Select each lane of the next cycle
  logic [LMC_LANES-1:0][RING_W-1:0]     lane_slot;
  logic [LMC_LANES-1:0]                 lane_take;
  logic [LMC_LANES-1:0][RING_DEPTH-1:0] lane_select;
  logic [LMC_LANES-1:0][LMC_BEATS-1:0]  lane_bypass;

  always_comb begin
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      lane_slot[lane] = slot_base + RING_W'(beats) + RING_W'(lane);
      lane_take[lane] = (lane < 32'(beats));
      for (int unsigned slot = 0; slot < RING_DEPTH; slot++) begin
        lane_select[lane][slot] = lane_take[lane] && ring_valid_q[slot]
                                  && (lane_slot[lane] == RING_W'(slot));
      end
      for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
        lane_bypass[lane][beat] = place_next_cycle[beat] && (place_offset[beat] == RING_W'(lane));
      end
    end
  end

  // Select the slot that each later beat is written into
  logic [RING_DEPTH-1:0][LMC_BEATS-1:0] ring_write;

  always_comb begin
    for (int unsigned slot = 0; slot < RING_DEPTH; slot++) begin
      for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
        ring_write[slot][beat] = place_later[beat] && (place_slot[beat] == RING_W'(slot));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_valid_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
        if (lane_take[lane]) begin
          ring_valid_q[lane_slot[lane]] <= 1'b0;
        end
      end
      for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
        if (place_later[beat]) begin
          ring_valid_q[place_slot[beat]] <= 1'b1;
        end
      end
    end
  end

  // Split the beats across the ring slices
  logic         [RING_SLICES-1:0][LMC_BEATS-1:0][SLICE_W-1:0] slice_place_beat;
  logic         [RING_SLICES-1:0][LMC_LANES-1:0][SLICE_W-1:0] slice_lane_beat;
  placed_beat_t [LMC_LANES-1:0]                               lane_beat;

  always_comb begin
    for (int unsigned slice = 0; slice < RING_SLICES; slice++) begin
      for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
        slice_place_beat[slice][beat] = place_beat[beat][slice*SLICE_W+:SLICE_W];
      end
      for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
        lane_beat[lane][slice*SLICE_W+:SLICE_W] = slice_lane_beat[slice][lane];
      end
    end
  end

  for (genvar slice = 0; slice < RING_SLICES; slice++) begin : g_ring
    lmc_slot_ring #(
      .WIDTH (SLICE_W),
      .DEPTH (RING_DEPTH)
    ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .place_beat  (slice_place_beat[slice]),
      .place_write (ring_write),
      .lane_select (lane_select),
      .lane_bypass (lane_bypass),
      .lane_beat   (slice_lane_beat[slice])
    );
  end

  // Drive the lanes from the slice registers
  always_comb begin
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      slot_phy_wr_beat[lane] = lane_beat[lane].beat;
      write_beat_index[lane] = lane_beat[lane].index;
      write_beat_layer[lane] = lane_beat[lane].layer;
    end
  end

endmodule

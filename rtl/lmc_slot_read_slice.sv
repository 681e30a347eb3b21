// Read data slice

module lmc_slot_read_slice
  import lmc_pkg::*;
#(
    parameter  int unsigned WIDTH      = 34,
    localparam int unsigned HELD_BEATS = LMC_BEATS - 1
) (
  input  logic                                                    clk,
  input  logic [LMC_LANES-1:0][WIDTH-1:0]                         pins_slice_beat,
  input  logic [LMC_LANES-1:0]                                    control_slice_capture_load,
  input  logic [LMC_LAYERS_MAX-1:0][HELD_BEATS-1:0][LMC_LANES-1:0] control_slice_held_write,
  input  logic [LMC_BEATS-1:0][LMC_LANES-1:0]                     control_slice_line_select,
  input  logic [HELD_BEATS-1:0]                                   control_slice_line_held,
  input  logic [LMC_LAYER_W-1:0]                                  control_slice_line_layer,
  input  logic [LMC_BEATS-1:0][LMC_LANES-1:0]                     control_slice_early_pins_select,
  input  logic [LMC_BEATS-1:0][LMC_LANES-1:0]                     control_slice_early_capture_select,
  input  logic [HELD_BEATS-1:0]                                   control_slice_early_held,
  input  logic [LMC_LAYER_W-1:0]                                  control_slice_early_layer,
  output logic [LMC_BEATS-1:0][WIDTH-1:0]                         slice_read_line,
  output logic [LMC_BEATS-1:0][WIDTH-1:0]                         slice_read_early
);

  // Capture the decoded lanes
  //
  // Load data only when a beat arrives or is expected, to save power on idle
  // lanes. An expected beat without a valid arrives already marked missing.
  logic [LMC_LANES-1:0][WIDTH-1:0] capture_q;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      if (control_slice_capture_load[lane]) begin
        capture_q[lane] <= pins_slice_beat[lane];
      end
    end
  end

  // Hold the early beats of each burst, the highest lane last
  logic [WIDTH-1:0] held_q[LMC_LAYERS_MAX][HELD_BEATS];

  always_ff @(posedge clk) begin
    for (int unsigned layer = 0; layer < LMC_LAYERS_MAX; layer++) begin
      for (int unsigned beat = 0; beat < HELD_BEATS; beat++) begin
        for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
          if (control_slice_held_write[layer][beat][lane]) begin
            held_q[layer][beat] <= capture_q[lane];
          end
        end
      end
    end
  end

  // Read the held beats of both lines
  logic [LMC_BEATS-1:0][WIDTH-1:0] line_held;
  logic [LMC_BEATS-1:0][WIDTH-1:0] early_held;

  always_comb begin
    line_held  = '0;
    early_held = '0;
    for (int unsigned beat = 0; beat < HELD_BEATS; beat++) begin
      if (control_slice_line_held[beat]) begin
        line_held[beat] = held_q[control_slice_line_layer][beat];
      end
      if (control_slice_early_held[beat]) begin
        early_held[beat] = held_q[control_slice_early_layer][beat];
      end
    end
  end

  // Assemble the completed line
  always_comb begin
    for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
      slice_read_line[beat] = line_held[beat];
      for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
        if (control_slice_line_select[beat][lane]) begin
          slice_read_line[beat] = slice_read_line[beat] | capture_q[lane];
        end
      end
    end
  end

  // Assemble the early line, with the beats at the pins joined last
  always_comb begin
    for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
      logic [WIDTH-1:0] from_pins;
      logic [WIDTH-1:0] from_stored;
      from_pins   = '0;
      from_stored = early_held[beat];
      for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
        if (control_slice_early_pins_select[beat][lane]) begin
          from_pins = from_pins | pins_slice_beat[lane];
        end
        if (control_slice_early_capture_select[beat][lane]) begin
          from_stored = from_stored | capture_q[lane];
        end
      end
      slice_read_early[beat] = from_pins | from_stored;
    end
  end

endmodule

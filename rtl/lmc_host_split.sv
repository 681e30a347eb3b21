// Burst to line access calculator

module lmc_host_split
  import lmc_pkg::*;
(
  input  logic [LMC_AXI_ADDR_WIDTH-1:0] addr,
  input  logic [2:0]                    size,
  input  logic [1:0]                    burst,
  input  logic [7:0]                    len,
  input  logic [8:0]                    beats_left,
  input  logic [LMC_BLOCK_SEL_W-1:0]    capacity_log2,
  output logic [LMC_BLOCK_W-1:0]        block,
  output logic [8:0]                    access_beats,
  output logic                          access_last,
  output logic                          access_decerr,
  output logic [LMC_AXI_ADDR_WIDTH-1:0] next_addr
);

  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_WRAP  = 2'd2;
  localparam int unsigned LINE_LOG2  = 6;
  localparam int unsigned WRAP_MAX_LOG2 = 10;

  // Treat sizes above the bus width as full width
  logic [2:0] size_used;
  logic [5:0] size_mask;
  logic [6:0] line_offset;
  logic [6:0] beats_to_line_end;

  assign size_used         = (size > 3'd6) ? 3'd6 : size;
  assign size_mask         = 6'((7'd1 << size_used) - 7'd1);
  assign line_offset       = {1'b0, addr[5:0] & ~size_mask};
  assign beats_to_line_end = (7'd64 - line_offset) >> size_used;

  // Wrap container, legal only for 2, 4, 8 or 16 beats
  logic [2:0]                 wrap_beats_log2;
  logic                       wrap_legal;
  logic [3:0]                 wrap_log2;
  logic [WRAP_MAX_LOG2-1:0]   wrap_mask;
  logic                       wrap_burst;
  logic                       wrap_in_line;

  always_comb begin
    wrap_legal = 1'b1;
    unique case (len)
      8'd1:    wrap_beats_log2 = 3'd1;
      8'd3:    wrap_beats_log2 = 3'd2;
      8'd7:    wrap_beats_log2 = 3'd3;
      8'd15:   wrap_beats_log2 = 3'd4;
      default: begin
        wrap_beats_log2 = 3'd0;
        wrap_legal      = 1'b0;
      end
    endcase
  end

  assign wrap_log2    = {1'b0, size_used} + {1'b0, wrap_beats_log2};
  assign wrap_mask    = WRAP_MAX_LOG2'((11'd1 << wrap_log2) - 11'd1);
  assign wrap_burst   = (burst == BURST_WRAP) && wrap_legal;
  assign wrap_in_line = wrap_burst && (32'(wrap_log2) <= LINE_LOG2);

  // Take every remaining beat of the line, or all of them when the burst stays in one line
  logic whole_burst;

  assign whole_burst  = (burst == BURST_FIXED) || wrap_in_line;
  assign access_beats = (whole_burst || (beats_left < {2'b00, beats_to_line_end}))
                        ? beats_left : {2'b00, beats_to_line_end};
  assign access_last  = (access_beats == beats_left);
  assign block        = addr[LMC_AXI_ADDR_WIDTH-1:LINE_LOG2];

  // Step to the next line, back to the container start at the wrap boundary
  logic [LMC_AXI_ADDR_WIDTH-1:0] line_next;

  assign line_next = {block + LMC_BLOCK_W'(1), 6'b0};

  always_comb begin
    next_addr = line_next;
    if (wrap_burst && !wrap_in_line && ((line_next[WRAP_MAX_LOG2-1:0] & wrap_mask) == '0)) begin
      next_addr = {addr[LMC_AXI_ADDR_WIDTH-1:WRAP_MAX_LOG2],
                   addr[WRAP_MAX_LOG2-1:0] & ~wrap_mask};
    end
  end

  // Flag any block bit at or above the capacity
  logic [LMC_BLOCK_W-1:0] capacity_mask;

  always_comb begin
    for (int unsigned index = 0; index < LMC_BLOCK_W; index++) begin
      capacity_mask[index] = 32'(capacity_log2) > index;
    end
  end

  assign access_decerr = |(block & ~capacity_mask);

endmodule

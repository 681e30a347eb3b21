// Bit slice of the write beat ring

module lmc_slot_ring
  import lmc_pkg::*;
#(
  parameter int unsigned WIDTH = 38,
  parameter int unsigned DEPTH = 32
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic [LMC_BEATS-1:0][WIDTH-1:0]     place_beat,
  input  logic [DEPTH-1:0][LMC_BEATS-1:0]     place_write,
  input  logic [LMC_LANES-1:0][DEPTH-1:0]     lane_select,
  input  logic [LMC_LANES-1:0][LMC_BEATS-1:0] lane_bypass,
  output logic [LMC_LANES-1:0][WIDTH-1:0]     lane_beat
);

  // The parent decodes every select, so each is one-hot or zero and the
  // selects below are AND-OR trees without priority.
  logic [DEPTH-1:0][WIDTH-1:0] ring_beat_q;

  // Pick the beat written into each slot
  logic [DEPTH-1:0][WIDTH-1:0] write_beat;
  logic [DEPTH-1:0]            write_enable;

  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      write_enable[slot] = |place_write[slot];
      write_beat[slot]   = '0;
      for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
        write_beat[slot] |= {WIDTH{place_write[slot][beat]}} & place_beat[beat];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (write_enable[slot]) begin
        ring_beat_q[slot] <= write_beat[slot];
      end
    end
  end

  // Read each lane from its slot or from a beat placed this cycle
  logic [LMC_LANES-1:0][WIDTH-1:0] lane_ring;
  logic [LMC_LANES-1:0][WIDTH-1:0] lane_place;
  logic [LMC_LANES-1:0][WIDTH-1:0] lane_next;

  always_comb begin
    for (int unsigned lane = 0; lane < LMC_LANES; lane++) begin
      lane_ring[lane]  = '0;
      lane_place[lane] = '0;
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        lane_ring[lane] |= {WIDTH{lane_select[lane][slot]}} & ring_beat_q[slot];
      end
      for (int unsigned beat = 0; beat < LMC_BEATS; beat++) begin
        lane_place[lane] |= {WIDTH{lane_bypass[lane][beat]}} & place_beat[beat];
      end
      lane_next[lane] = (|lane_bypass[lane]) ? lane_place[lane] : lane_ring[lane];
    end
  end

  // Drive the lanes from a register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_beat <= '0;
    end else begin
      lane_beat <= lane_next;
    end
  end

endmodule

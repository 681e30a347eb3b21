// Write beat ring slice checker

module lmc_slot_ring_checker
  import lmc_pkg::*;
#(
  parameter int unsigned DEPTH = 32
) (
  input logic                                clk,
  input logic                                rst_n,
  input logic [DEPTH-1:0][LMC_BEATS-1:0]     place_write,
  input logic [LMC_LANES-1:0][DEPTH-1:0]     lane_select,
  input logic [LMC_LANES-1:0][LMC_BEATS-1:0] lane_bypass
);

  // Write selects
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    a_write_onehot : assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(place_write[slot]));
  end

  for (genvar beat = 0; beat < LMC_BEATS; beat++) begin : g_beat
    logic [DEPTH-1:0] beat_slots;

    always_comb begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        beat_slots[slot] = place_write[slot][beat];
      end
    end

    a_beat_one_slot : assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(beat_slots));
  end

  // Lane selects
  //
  // A lane that takes a ring beat and a beat placed in this cycle would put two
  // bursts in one bus slot. The slice lets the placed beat win, so the ring beat
  // would be lost without a trace at the pins.
  for (genvar lane = 0; lane < LMC_LANES; lane++) begin : g_lane
    a_select_onehot : assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(lane_select[lane]));

    a_bypass_onehot : assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(lane_bypass[lane]));

    a_lane_one_source : assert property (@(posedge clk) disable iff (!rst_n)
      !((|lane_select[lane]) && (|lane_bypass[lane])));
  end

endmodule

bind lmc_slot_ring lmc_slot_ring_checker #(
  .DEPTH (DEPTH)
) u_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .place_write (place_write),
  .lane_select (lane_select),
  .lane_bypass (lane_bypass)
);

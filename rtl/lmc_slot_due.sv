// Slot engine due-cycle ring

module lmc_slot_due #(
    parameter int unsigned DEPTH     = 64,
    parameter int unsigned PAYLOAD_W = 4,
    localparam int unsigned DUE_W = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [    DUE_W-1:0] cycle_count,
    input  logic                 book_valid,
    input  logic [    DUE_W-1:0] book_cycle,
    input  logic [PAYLOAD_W-1:0] book_payload,
    output logic                 due_now,
    output logic [PAYLOAD_W-1:0] due_payload
);

  logic [    DEPTH-1:0] due_valid_q;
  logic [PAYLOAD_W-1:0] due_payload_q[DEPTH];

  assign due_now     = due_valid_q[cycle_count];
  assign due_payload = due_payload_q[cycle_count];

  // Clear the slot of this cycle and book the new one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_valid_q <= '0;
    end else begin
      if (due_now) begin
        due_valid_q[cycle_count] <= 1'b0;
      end
      if (book_valid) begin
        due_valid_q[book_cycle] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (book_valid) begin
      due_payload_q[book_cycle] <= book_payload;
    end
  end

endmodule

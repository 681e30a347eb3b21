// Round-robin arbiter

module lmc_queue_rr_arbiter #(
    parameter int unsigned WIDTH = 64
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] request,
    input  logic             advance,
    output logic [WIDTH-1:0] grant,
    output logic             grant_valid
);

  logic [WIDTH-1:0] mask_q;
  logic [WIDTH-1:0] masked_request;
  logic [WIDTH-1:0] masked_grant;
  logic [WIDTH-1:0] plain_grant;

  // Prefer requests at or above the pointer, then wrap
  assign masked_request = request & mask_q;
  assign masked_grant   = masked_request & ~(masked_request - WIDTH'(1));
  assign plain_grant    = request & ~(request - WIDTH'(1));
  assign grant          = (masked_request != '0) ? masked_grant : plain_grant;
  assign grant_valid    = (request != '0);

  // Move the pointer past the granted request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && grant_valid) begin
      mask_q <= ~((grant << 1) - WIDTH'(1));
    end
  end

endmodule

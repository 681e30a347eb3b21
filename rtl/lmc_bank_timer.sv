// Bank engine down-counter

module lmc_bank_timer #(
  parameter int unsigned WIDTH = 8
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             load,
  input  logic [WIDTH-1:0] load_value,
  input  logic             load_zero,
  output logic             zero_q,
  output logic             zero_next
);

  logic [WIDTH-1:0] count_q;
  logic [WIDTH-1:0] count_less;
  logic [WIDTH-1:0] count_d;
  logic             count_en;

  // Count down and hold at zero
  assign count_less = (count_q == '0) ? '0 : count_q - 1'b1;

  // Keep the later of the running and the new deadline
  assign count_d  = (load && (load_value > count_less)) ? load_value : count_less;
  assign count_en = load || (count_q != '0);

  // Flag a zero count for the next cycle without waiting for the mux. The caller
  // decodes the zero flag of a selected load value ahead of its select.
  assign zero_next = (count_q[WIDTH-1:1] == '0) && (!load || load_zero);
  assign zero_q    = (count_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= count_d;
    end
  end

endmodule

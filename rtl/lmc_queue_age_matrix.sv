// Queue age matrix

module lmc_queue_age_matrix #(
    parameter int unsigned ENTRIES = 64
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [ENTRIES-1:0]              alloc_q,
    input  logic [ENTRIES-1:0]              load,
    output logic [ENTRIES-1:0][ENTRIES-1:0] older
);

  // Write only the row and column of the entry being allocated. Its row takes
  // every allocated entry as older and its column clears, so it starts younger
  // than all others. Bits left behind by a freed entry are never read, because
  // the scheduler compares only valid entries and the column clears on reuse.
  for (genvar row = 0; row < ENTRIES; row++) begin : g_row
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        older[row] <= '0;
      end else if (load[row]) begin
        older[row] <= alloc_q & ~(ENTRIES'(1) << row);
      end else if (load != '0) begin
        older[row] <= older[row] & ~load;
      end
    end
  end

endmodule

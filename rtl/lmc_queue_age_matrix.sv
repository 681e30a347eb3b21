// Queue age matrix

module lmc_queue_age_matrix #(
    parameter int unsigned ENTRIES = 64
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [ENTRIES-1:0]              alloc_q,
    input  logic [ENTRIES-1:0]              alloc_next,
    output logic [ENTRIES-1:0][ENTRIES-1:0] older
);

  logic                            update_enable;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_next;

  // Keep every free row equal to the allocated set, so that an entry
  // allocated in cycle k already shows every other entry as older during
  // cycle k. A freed entry clears its column, so a reused entry starts
  // younger than all others.
  always_comb begin
    for (int row = 0; row < ENTRIES; row++) begin
      older_next[row] = alloc_next[row] ? (older[row] & alloc_next) : alloc_next;
    end
  end

  assign update_enable = (alloc_next != alloc_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older <= '0;
    end else if (update_enable) begin
      older <= older_next;
    end
  end

endmodule

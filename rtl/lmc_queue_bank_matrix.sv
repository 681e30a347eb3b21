// Queue same-bank matrices

module lmc_queue_bank_matrix
  import lmc_pkg::*;
#(
    parameter int unsigned RD_ENTRIES = 64,
    parameter int unsigned WR_ENTRIES = 64
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic [    RD_ENTRIES-1:0]                     rd_alloc_q,
    input  logic [    WR_ENTRIES-1:0]                     wr_alloc_q,
    input  logic [    RD_ENTRIES-1:0]                     rd_load,
    input  logic [    WR_ENTRIES-1:0]                     wr_load,
    input  logic [LMC_BANK_IDX_W-1:0]                     rd_load_bank,
    input  logic [LMC_BANK_IDX_W-1:0]                     wr_load_bank,
    input  logic [    RD_ENTRIES-1:0][LMC_BANK_IDX_W-1:0] rd_bank_q,
    input  logic [    WR_ENTRIES-1:0][LMC_BANK_IDX_W-1:0] wr_bank_q,
    output logic [    RD_ENTRIES-1:0][    RD_ENTRIES-1:0] rd_same,
    output logic [    WR_ENTRIES-1:0][    WR_ENTRIES-1:0] wr_same,
    output logic [    RD_ENTRIES-1:0][    WR_ENTRIES-1:0] rw_same
);

  logic                  rd_load_any;
  logic                  wr_load_any;
  logic                  pair_same;
  logic [RD_ENTRIES-1:0] rd_new_rd;
  logic [RD_ENTRIES-1:0] wr_new_rd;
  logic [WR_ENTRIES-1:0] wr_new_wr;
  logic [WR_ENTRIES-1:0] rd_new_wr;

  assign rd_load_any = |rd_load;
  assign wr_load_any = |wr_load;

  // Compare the new entries with every allocated entry of both queues
  always_comb begin
    for (int i = 0; i < RD_ENTRIES; i++) begin
      rd_new_rd[i] = rd_alloc_q[i] && (rd_bank_q[i] == rd_load_bank);
      wr_new_rd[i] = rd_alloc_q[i] && (rd_bank_q[i] == wr_load_bank);
    end
    for (int j = 0; j < WR_ENTRIES; j++) begin
      wr_new_wr[j] = wr_alloc_q[j] && (wr_bank_q[j] == wr_load_bank);
      rd_new_wr[j] = wr_alloc_q[j] && (wr_bank_q[j] == rd_load_bank);
    end
  end

  // Compare a read and a write allocated together with each other
  assign pair_same = rd_load_any && wr_load_any && (rd_load_bank == wr_load_bank);

  // Read with read: write the new row and column, with the diagonal set
  for (genvar row = 0; row < RD_ENTRIES; row++) begin : g_rd_rd
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_same[row] <= '0;
      end else if (rd_load[row]) begin
        rd_same[row] <= rd_new_rd | (RD_ENTRIES'(1) << row);
      end else if (rd_load_any) begin
        rd_same[row] <= (rd_same[row] & ~rd_load) | (rd_new_rd[row] ? rd_load : '0);
      end
    end
  end

  // Write with write
  for (genvar row = 0; row < WR_ENTRIES; row++) begin : g_wr_wr
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_same[row] <= '0;
      end else if (wr_load[row]) begin
        wr_same[row] <= wr_new_wr | (WR_ENTRIES'(1) << row);
      end else if (wr_load_any) begin
        wr_same[row] <= (wr_same[row] & ~wr_load) | (wr_new_wr[row] ? wr_load : '0);
      end
    end
  end

  // Read with write, one row per read entry
  for (genvar row = 0; row < RD_ENTRIES; row++) begin : g_rd_wr
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rw_same[row] <= '0;
      end else if (rd_load[row]) begin
        rw_same[row] <= rd_new_wr | (pair_same ? wr_load : '0);
      end else if (wr_load_any) begin
        rw_same[row] <= (rw_same[row] & ~wr_load) | (wr_new_rd[row] ? wr_load : '0);
      end
    end
  end

endmodule

// Row-sparing table

module lmc_map_spare_table
  import lmc_pkg::*;
#(
  parameter int unsigned SPARE_ENTRIES = LMC_SPARE_ENTRIES
) (
  input  logic                               clk,
  input  logic                               rst_n,
  input  lmc_spare_wr_t                      seq_map_spare_wr,
  input  lmc_spare_wr_t                      regs_map_spare_wr,
  input  logic [LMC_SPARE_IDX_W-1:0]         regs_map_spare_raddr,
  output lmc_spare_ent_t                     map_regs_spare_rdata,
  output lmc_spare_ent_t [SPARE_ENTRIES-1:0] spare_entries
);

  lmc_spare_ent_t [SPARE_ENTRIES-1:0] entry_q;
  logic [SPARE_ENTRIES-1:0]           seq_write_hit;
  logic [SPARE_ENTRIES-1:0]           regs_write_hit;

  // Decode both write ports
  always_comb begin
    for (int unsigned entry = 0; entry < SPARE_ENTRIES; entry++) begin
      seq_write_hit[entry]  = seq_map_spare_wr.valid
                              && (32'(seq_map_spare_wr.index) == entry);
      regs_write_hit[entry] = regs_map_spare_wr.valid
                              && (32'(regs_map_spare_wr.index) == entry);
    end
  end

  // Store entries, the sequencer's swap ahead of software
  for (genvar entry = 0; entry < SPARE_ENTRIES; entry++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q[entry] <= '0;
      end else if (seq_write_hit[entry]) begin
        entry_q[entry] <= seq_map_spare_wr.entry;
      end else if (regs_write_hit[entry]) begin
        entry_q[entry] <= regs_map_spare_wr.entry;
      end
    end
  end

  assign spare_entries = entry_q;

  // Read back for the register block through one index mux
  assign map_regs_spare_rdata = (32'(regs_map_spare_raddr) < SPARE_ENTRIES) ?
                                entry_q[regs_map_spare_raddr] : '0;

endmodule

// Scheduler oldest-first pick

module lmc_sched_pick #(
    parameter int unsigned ENTRIES = 64
) (
    input  logic [ENTRIES-1:0]              cand_s0,
    input  logic [ENTRIES-1:0]              urgent_s0,
    input  logic [ENTRIES-1:0]              qos_s0,
    input  logic [ENTRIES-1:0][ENTRIES-1:0] older_s0,
    input  logic                            rank_enable,
    output logic [ENTRIES-1:0]              grant_s0,
    output logic                            found_s0,
    output logic [        1:0]              rank_s0
);

  logic [        3:0] rank_present;
  logic [        1:0] rank_top;
  logic [ENTRIES-1:0] rank_match;
  logic [ENTRIES-1:0] pool;

  // Find the best rank that has a candidate
  always_comb begin
    for (int r = 0; r < 4; r++) begin
      rank_present[r] = |(cand_s0 & (r[1] ? urgent_s0 : ~urgent_s0) & (r[0] ? qos_s0 : ~qos_s0));
    end
  end

  always_comb begin
    if (rank_present[3]) begin
      rank_top = 2'd3;
    end else if (rank_present[2]) begin
      rank_top = 2'd2;
    end else if (rank_present[1]) begin
      rank_top = 2'd1;
    end else begin
      rank_top = 2'd0;
    end
  end

  // Keep the best rank only
  assign rank_match = (rank_top[1] ? urgent_s0 : ~urgent_s0) & (rank_top[0] ? qos_s0 : ~qos_s0);
  assign pool       = rank_enable ? (cand_s0 & rank_match) : cand_s0;

  // Grant the entry with no older entry in the pool
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      grant_s0[i] = pool[i] && !(|(pool & older_s0[i]));
    end
  end

  assign found_s0 = |cand_s0;
  assign rank_s0  = rank_enable ? rank_top : {|(grant_s0 & urgent_s0), |(grant_s0 & qos_s0)};

endmodule

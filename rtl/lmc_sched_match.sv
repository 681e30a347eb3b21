// Scheduler bank match across one queue

module lmc_sched_match
  import lmc_pkg::*;
#(
    parameter int unsigned ENTRIES = 64
) (
    input  logic [       ENTRIES-1:0][LMC_BANK_IDX_W-1:0] bank_s0,
    input  logic [       ENTRIES-1:0]                     hit_s0,
    input  logic [       ENTRIES-1:0]                     conflict_s0,
    input  logic [       ENTRIES-1:0]                     dir_valid_s0,
    input  logic [       ENTRIES-1:0]                     urgent_s0,
    input  logic [       ENTRIES-1:0]                     qos_s0,
    input  logic [       ENTRIES-1:0]                     exclude_s0,
    input  logic [LMC_BANK_IDX_W-1:0]                     target_bank_s0,
    output logic                                          any_hit_s0,
    output logic                                          any_conflict_s0,
    output logic [               3:0]                     dir_hit_rank_s0,
    output logic [               3:0]                     dir_conflict_rank_s0
);

  logic [ENTRIES-1:0]              same_bank;
  logic [        3:0][ENTRIES-1:0] rank_sel;

  // Compare every entry bank with the target
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      same_bank[i] = bank_s0[i] == target_bank_s0;
    end
  end

  // Split by rank
  always_comb begin
    for (int r = 0; r < 4; r++) begin
      rank_sel[r] = (r[1] ? urgent_s0 : ~urgent_s0) & (r[0] ? qos_s0 : ~qos_s0);
    end
  end

  assign any_hit_s0      = |(same_bank & hit_s0 & ~exclude_s0);
  assign any_conflict_s0 = |(same_bank & conflict_s0);

  always_comb begin
    for (int r = 0; r < 4; r++) begin
      dir_hit_rank_s0[r]      = |(same_bank & hit_s0 & dir_valid_s0 & rank_sel[r]);
      dir_conflict_rank_s0[r] = |(same_bank & conflict_s0 & dir_valid_s0 & rank_sel[r]);
    end
  end

endmodule

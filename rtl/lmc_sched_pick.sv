// Scheduler oldest-first pick

module lmc_sched_pick #(
    parameter int unsigned ENTRIES = 64
) (
    input  logic [ENTRIES-1:0]              cand_s0,
    input  logic [ENTRIES-1:0][        1:0] class_s0,
    input  logic [ENTRIES-1:0][ENTRIES-1:0] older_s0,
    input  logic                            class_enable,
    output logic [ENTRIES-1:0]              grant_s0,
    output logic                            found_s0,
    output logic [        1:0]              class_top_s0
);

  logic [ENTRIES-1:0][        1:0] class_used;
  logic [        3:0][ENTRIES-1:0] pool;
  logic [        3:0]              present;
  logic [ENTRIES-1:0]              class_grant;

  // Split the candidates by class
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      class_used[i] = class_enable ? class_s0[i] : 2'd0;
    end
    for (int r = 0; r < 4; r++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        pool[r][i] = cand_s0[i] && (class_used[i] == 2'(r));
      end
    end
    for (int r = 0; r < 4; r++) begin
      logic [ENTRIES-1:0] of_class;
      for (int i = 0; i < ENTRIES; i++) begin
        of_class[i] = cand_s0[i] && (class_s0[i] == 2'(r));
      end
      present[r] = |of_class;
    end
  end

  // Grant the oldest candidate of every class side by side
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      class_grant[i] = cand_s0[i] && !(|(pool[class_used[i]] & older_s0[i]));
    end
  end

  // Keep the highest class that has a candidate
  always_comb begin
    if (present[3]) begin
      class_top_s0 = 2'd3;
    end else if (present[2]) begin
      class_top_s0 = 2'd2;
    end else if (present[1]) begin
      class_top_s0 = 2'd1;
    end else begin
      class_top_s0 = 2'd0;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      grant_s0[i] = class_grant[i] && (!class_enable || (class_s0[i] == class_top_s0));
    end
  end

  assign found_s0 = |cand_s0;

endmodule

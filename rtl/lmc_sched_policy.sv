// Scheduler bank policy

module lmc_sched_policy
  import lmc_pkg::*;
#(
    parameter int unsigned RD_ENTRIES = 64,
    parameter int unsigned WR_ENTRIES = 64
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    merged,
    input  logic                                                    in_order,
    input  logic           [                5:0]                    hit_limit,
    input  lmc_cmd_issue_t                                          cmd_s1,
    input  logic           [ LMC_BANKS_MAX-1:0]                     bank_all_open,
    input  logic           [    RD_ENTRIES-1:0][    RD_ENTRIES-1:0] queue_sched_rd_older,
    input  logic           [    WR_ENTRIES-1:0][    WR_ENTRIES-1:0] queue_sched_wr_older,
    input  logic           [    RD_ENTRIES-1:0][LMC_BANK_IDX_W-1:0] rd_bank_s0,
    input  logic           [    RD_ENTRIES-1:0]                     rd_hit_s0,
    input  logic           [    RD_ENTRIES-1:0]                     rd_conflict_s0,
    input  logic           [    RD_ENTRIES-1:0]                     rd_dir_valid_s0,
    input  logic           [    RD_ENTRIES-1:0][               1:0] rd_class_s0,
    input  logic           [    WR_ENTRIES-1:0][LMC_BANK_IDX_W-1:0] wr_bank_s0,
    input  logic           [    WR_ENTRIES-1:0]                     wr_hit_s0,
    input  logic           [    WR_ENTRIES-1:0]                     wr_conflict_s0,
    input  logic           [    WR_ENTRIES-1:0]                     wr_dir_valid_s0,
    input  logic           [    WR_ENTRIES-1:0][               1:0] wr_class_s0,
    output logic           [ LMC_BANKS_MAX-1:0]                     col_hold_s0,
    output logic           [ LMC_BANKS_MAX-1:0]                     pre_veto_s0,
    output logic           [ LMC_BANKS_MAX-1:0]                     auto_pre_s0,
    output logic           [ LMC_BANKS_MAX-1:0]                     hit_any_s0,
    output logic           [ LMC_BANKS_MAX-1:0]                     limit_closed_s0,
    output logic           [    RD_ENTRIES-1:0]                     rd_limit_hold_s0,
    output logic           [    WR_ENTRIES-1:0]                     wr_limit_hold_s0
);

  localparam int unsigned BANKS = LMC_BANKS_MAX;
  localparam int unsigned RD_IDX_W = (RD_ENTRIES > 1) ? $clog2(RD_ENTRIES) : 1;
  localparam int unsigned WR_IDX_W = (WR_ENTRIES > 1) ? $clog2(WR_ENTRIES) : 1;

  localparam int unsigned ENTRIES = RD_ENTRIES + WR_ENTRIES;
  localparam int unsigned TREE = 1 << $clog2(ENTRIES);

  // Gather both queues as one list of entries
  logic [ENTRIES-1:0][LMC_BANK_IDX_W-1:0] entry_bank;
  logic [ENTRIES-1:0]                     entry_hit;
  logic [ENTRIES-1:0]                     entry_conflict;
  logic [ENTRIES-1:0]                     entry_dir_valid;
  logic [ENTRIES-1:0][1:0]                entry_class;

  assign entry_bank      = {wr_bank_s0, rd_bank_s0};
  assign entry_hit       = {wr_hit_s0, rd_hit_s0};
  assign entry_conflict  = {wr_conflict_s0, rd_conflict_s0};
  assign entry_dir_valid = {wr_dir_valid_s0, rd_dir_valid_s0};
  assign entry_class     = {wr_class_s0, rd_class_s0};

  // Decode each entry's bank
  logic [ENTRIES-1:0][BANKS-1:0] entry_onehot;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_onehot[i] = BANKS'(1) << entry_bank[i];
    end
  end

  // Per-bank sums: in-direction hits and conflicts by class at or above r, and every hit and conflict
  logic [3:0][BANKS-1:0] hit_class_ge;
  logic [3:0][BANKS-1:0] conflict_class_ge;
  logic [BANKS-1:0]      hit_two;
  logic [BANKS-1:0]      conflict_any;

  always_comb begin
    hit_class_ge      = '0;
    conflict_class_ge = '0;
    conflict_any      = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int r = 0; r < 4; r++) begin
        if (entry_dir_valid[i] && (entry_class[i] >= 2'(r))) begin
          hit_class_ge[r]      |= entry_hit[i] ? entry_onehot[i] : '0;
          conflict_class_ge[r] |= entry_conflict[i] ? entry_onehot[i] : '0;
        end
      end
      conflict_any |= entry_conflict[i] ? entry_onehot[i] : '0;
    end
  end

  // Find the banks with one and with two or more hits, pairing entries as a balanced tree
  logic [TREE-1:0][BANKS-1:0] hit_one_tree;
  logic [TREE-1:0][BANKS-1:0] hit_two_tree;

  always_comb begin
    for (int k = 0; k < TREE; k++) begin
      hit_one_tree[k] = '0;
      hit_two_tree[k] = '0;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      hit_one_tree[i] = entry_hit[i] ? entry_onehot[i] : '0;
    end
    for (int width = TREE / 2; width >= 1; width /= 2) begin
      for (int k = 0; k < width; k++) begin
        hit_two_tree[k] = hit_two_tree[2*k] | hit_two_tree[2*k+1] | (hit_one_tree[2*k] & hit_one_tree[2*k+1]);
        hit_one_tree[k] = hit_one_tree[2*k] | hit_one_tree[2*k+1];
      end
    end
    hit_any_s0 = hit_one_tree[0];
    hit_two    = hit_two_tree[0];
  end

  // Find the hits that would pass an older request of their own queue that waits for another row of their bank.
  // Only these count toward the hit limit and are held by it, so hits that are older than every waiting
  // request keep the row.
  logic [RD_ENTRIES-1:0] rd_jump;
  logic [WR_ENTRIES-1:0] wr_jump;
  logic [RD_ENTRIES-1:0] rd_jump_q;
  logic [WR_ENTRIES-1:0] wr_jump_q;

  // Compare each entry with the others in a generate loop of its own, because one procedural loop over
  // every pair of 64 entries passes the unroll limit of the synthesis front end
  for (genvar i = 0; i < RD_ENTRIES; i++) begin : g_rd_jump
    logic [RD_ENTRIES-1:0] waiting;

    always_comb begin
      for (int j = 0; j < RD_ENTRIES; j++) begin
        waiting[j] = rd_conflict_s0[j] && rd_dir_valid_s0[j] && (rd_bank_s0[j] == rd_bank_s0[i]);
      end
    end

    assign rd_jump[i] = rd_hit_s0[i] && rd_dir_valid_s0[i] && |(queue_sched_rd_older[i] & waiting);
  end

  for (genvar i = 0; i < WR_ENTRIES; i++) begin : g_wr_jump
    logic [WR_ENTRIES-1:0] waiting;

    always_comb begin
      for (int j = 0; j < WR_ENTRIES; j++) begin
        waiting[j] = wr_conflict_s0[j] && wr_dir_valid_s0[j] && (wr_bank_s0[j] == wr_bank_s0[i]);
      end
    end

    assign wr_jump[i] = wr_hit_s0[i] && wr_dir_valid_s0[i] && |(queue_sched_wr_older[i] & waiting);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_jump_q <= '0;
      wr_jump_q <= '0;
    end else begin
      rd_jump_q <= rd_jump;
      wr_jump_q <= wr_jump;
    end
  end

  // Decode the bank of the column command in the issue register
  logic [BANKS-1:0] col_any_to_bank;

  always_comb begin
    col_any_to_bank = '0;
    if (cmd_s1.col.valid) begin
      col_any_to_bank[{merged ? 3'b000 : cmd_s1.col.layer, cmd_s1.col.bank}] = 1'b1;
    end
  end

  // Count the column commands to each bank that passed an older request for another row
  logic [BANKS-1:0][5:0] served_q;
  logic [BANKS-1:0][5:0] served_d;
  logic [BANKS-1:0]      served_en;
  logic [BANKS-1:0]      col_to_bank;
  logic [BANKS-1:0]      limit_full;

  always_comb begin
    logic jumped;
    jumped = (cmd_s1.col_src == LMC_SRC_READ) ? rd_jump_q[cmd_s1.col_entry[RD_IDX_W-1:0]] :
                                                 wr_jump_q[cmd_s1.col_entry[WR_IDX_W-1:0]];
    col_to_bank = jumped ? col_any_to_bank : '0;
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [5:0] ahead;
      if (!bank_all_open[b] || !conflict_class_ge[0][b]) begin
        served_d[b] = '0;
      end else if (col_to_bank[b] && (served_q[b] != '1)) begin
        served_d[b] = served_q[b] + 6'd1;
      end else begin
        served_d[b] = served_q[b];
      end
      served_en[b]  = served_d[b] != served_q[b];
      ahead         = served_d[b];
      limit_full[b] = !in_order && (hit_limit != '0) && (ahead >= hit_limit);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_q <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (served_en[b]) begin
          served_q[b] <= served_d[b];
        end
      end
    end
  end

  // Mark the open rows that have served a column command since their activate
  logic [BANKS-1:0] row_used_q;
  logic [BANKS-1:0] row_used_d;
  logic [BANKS-1:0] row_used_en;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      row_used_d[b]  = bank_all_open[b] && (row_used_q[b] || col_any_to_bank[b]);
      row_used_en[b] = row_used_d[b] != row_used_q[b];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_used_q <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (row_used_en[b]) begin
          row_used_q[b] <= row_used_d[b];
        end
      end
    end
  end

  // Keep each bank that reached its limit until its next ACT. QoS does not order the requests of such a bank,
  // so the ACT after the limit's precharge goes to the oldest request rather than back to a younger high-QoS
  // hit of the row just closed.
  logic [BANKS-1:0] limit_closed_q;
  logic [BANKS-1:0] act_to_bank;

  always_comb begin
    act_to_bank = '0;
    for (int p = 0; p < 2; p++) begin
      if (cmd_s1.row[p].valid && (cmd_s1.row[p].op == LMC_ROW_ACT)) begin
        act_to_bank[{merged ? 3'b000 : cmd_s1.row[p].layer, cmd_s1.row[p].bank}] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_closed_q <= '0;
    end else begin
      limit_closed_q <= (limit_closed_q | limit_full) & ~act_to_bank;
    end
  end

  assign limit_closed_s0 = limit_closed_q | limit_full;

  // Look up the limit of each entry's bank
  logic [ENTRIES-1:0] entry_limit;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_limit[i] = |(entry_onehot[i] & limit_full);
    end
  end

  // Hold the hits that would pass an older request once the bank has reached its limit
  always_comb begin
    for (int i = 0; i < RD_ENTRIES; i++) begin
      rd_limit_hold_s0[i] = rd_jump[i] && entry_limit[i];
    end
    for (int i = 0; i < WR_ENTRIES; i++) begin
      wr_limit_hold_s0[i] = wr_jump[i] && entry_limit[RD_ENTRIES+i];
    end
  end

  // Find the banks with a hit that the limit does not hold
  logic [ENTRIES-1:0] entry_jump;
  logic [BANKS-1:0]   hit_free;

  assign entry_jump = {wr_jump, rd_jump};

  always_comb begin
    hit_free = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      hit_free |= (entry_hit[i] && entry_dir_valid[i] && !entry_jump[i]) ? entry_onehot[i] : '0;
    end
  end

  // Let the best class decide each bank: hits keep the row while a hit ranks at least as high as every
  // waiting conflict, otherwise the hits are held and the precharge goes ahead. At the limit only the hits
  // that it does not hold keep the row, so a bank never has a column and a precharge candidate together.
  // A row that has served no column command yet yields only to a conflict past the age cap, because
  // closing it for QoS alone would throw its activate away.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic conflict_wins;
      conflict_wins = conflict_class_ge[2][b] && !hit_class_ge[2][b];
      for (int r = 0; r < 4; r++) begin
        conflict_wins |= row_used_d[b] && conflict_class_ge[r][b] && !hit_class_ge[r][b];
      end
      col_hold_s0[b] = !in_order && conflict_wins;
      pre_veto_s0[b] = !in_order && !conflict_wins && (limit_full[b] ? hit_free[b] : hit_class_ge[0][b]);
      auto_pre_s0[b] = conflict_any[b] && !hit_two[b];
    end
  end

endmodule

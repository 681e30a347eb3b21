// Scheduler bank policy

module lmc_sched_policy
  import lmc_pkg::*;
  import lmc_sched_pkg::*;
#(
    parameter int unsigned RD_ENTRIES = 64,
    parameter int unsigned WR_ENTRIES = 64
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      merged,
    input  logic                                                      in_order,
    input  logic              [              5:0]                     hit_limit,
    input  lmc_cmd_issue_t                                            cmd_s1,
    input  logic              [LMC_BANKS_MAX-1:0]                     bank_all_open,
    input  logic              [   RD_ENTRIES-1:0][    RD_ENTRIES-1:0] queue_sched_rd_older,
    input  logic              [   WR_ENTRIES-1:0][    WR_ENTRIES-1:0] queue_sched_wr_older,
    input  logic              [   RD_ENTRIES-1:0][    RD_ENTRIES-1:0] queue_sched_rd_same,
    input  logic              [   WR_ENTRIES-1:0][    WR_ENTRIES-1:0] queue_sched_wr_same,
    input  logic              [   RD_ENTRIES-1:0][    WR_ENTRIES-1:0] queue_sched_rw_same,
    input  logic              [   RD_ENTRIES-1:0][LMC_BANK_IDX_W-1:0] rd_bank_s0,
    input  logic              [   RD_ENTRIES-1:0]                     rd_hit_s0,
    input  logic              [   RD_ENTRIES-1:0]                     rd_conflict_s0,
    input  logic              [   RD_ENTRIES-1:0]                     rd_dir_valid_s0,
    input  logic              [   RD_ENTRIES-1:0][               1:0] rd_class_s0,
    input  logic              [   WR_ENTRIES-1:0][LMC_BANK_IDX_W-1:0] wr_bank_s0,
    input  logic              [   WR_ENTRIES-1:0]                     wr_hit_s0,
    input  logic              [   WR_ENTRIES-1:0]                     wr_conflict_s0,
    input  logic              [   WR_ENTRIES-1:0]                     wr_dir_valid_s0,
    input  logic              [   WR_ENTRIES-1:0][               1:0] wr_class_s0,
    output lmc_sched_policy_t [   RD_ENTRIES-1:0]                     rd_policy_s0,
    output lmc_sched_policy_t [   WR_ENTRIES-1:0]                     wr_policy_s0,
    output logic              [LMC_BANKS_MAX-1:0]                     hit_any_s0
);

  localparam int unsigned BANKS = LMC_BANKS_MAX;
  localparam int unsigned RD_IDX_W = (RD_ENTRIES > 1) ? $clog2(RD_ENTRIES) : 1;
  localparam int unsigned WR_IDX_W = (WR_ENTRIES > 1) ? $clog2(WR_ENTRIES) : 1;
  localparam int unsigned ENTRIES = RD_ENTRIES + WR_ENTRIES;
  localparam int unsigned CLASSES = 3;

  // Gather both queues as one list of entries, reads first
  logic [ENTRIES-1:0][LMC_BANK_IDX_W-1:0] entry_bank;
  logic [ENTRIES-1:0]                     entry_hit;
  logic [ENTRIES-1:0]                     entry_conflict;
  logic [ENTRIES-1:0]                     entry_dir_valid;
  logic [ENTRIES-1:0][               1:0] entry_class;

  assign entry_bank      = {wr_bank_s0, rd_bank_s0};
  assign entry_hit       = {wr_hit_s0, rd_hit_s0};
  assign entry_conflict  = {wr_conflict_s0, rd_conflict_s0};
  assign entry_dir_valid = {wr_dir_valid_s0, rd_dir_valid_s0};
  assign entry_class     = {wr_class_s0, rd_class_s0};

  // Mark the in-direction hits and conflicts of each class and above. No class exceeds 2.
  logic [CLASSES-1:0][ENTRIES-1:0] hit_class_ge;
  logic [CLASSES-1:0][ENTRIES-1:0] conflict_class_ge;

  always_comb begin
    for (int r = 0; r < CLASSES; r++) begin
      for (int k = 0; k < ENTRIES; k++) begin
        hit_class_ge[r][k]      = entry_hit[k] && entry_dir_valid[k] && (entry_class[k] >= 2'(r));
        conflict_class_ge[r][k] = entry_conflict[k] && entry_dir_valid[k] && (entry_class[k] >= 2'(r));
      end
    end
  end

  // Find the hits that would pass an older request of their own queue that waits for another row of their bank.
  // Only these count toward the hit limit and are held by it.
  logic [RD_ENTRIES-1:0] rd_jump;
  logic [WR_ENTRIES-1:0] wr_jump;
  logic [RD_ENTRIES-1:0] rd_jump_q;
  logic [WR_ENTRIES-1:0] wr_jump_q;
  logic [   ENTRIES-1:0] entry_jump;

  logic [RD_ENTRIES-1:0] rd_waiting;
  logic [WR_ENTRIES-1:0] wr_waiting;

  assign rd_waiting = conflict_class_ge[0][RD_ENTRIES-1:0];
  assign wr_waiting = conflict_class_ge[0][ENTRIES-1:RD_ENTRIES];

  for (genvar i = 0; i < RD_ENTRIES; i++) begin : g_rd_jump
    assign rd_jump[i] = rd_hit_s0[i] && rd_dir_valid_s0[i] &&
                        |(queue_sched_rd_older[i] & queue_sched_rd_same[i] & rd_waiting);
  end

  for (genvar i = 0; i < WR_ENTRIES; i++) begin : g_wr_jump
    assign wr_jump[i] = wr_hit_s0[i] && wr_dir_valid_s0[i] &&
                        |(queue_sched_wr_older[i] & queue_sched_wr_same[i] & wr_waiting);
  end

  assign entry_jump = {wr_jump, rd_jump};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_jump_q <= '0;
      wr_jump_q <= '0;
    end else begin
      rd_jump_q <= rd_jump;
      wr_jump_q <= wr_jump;
    end
  end

  // Decode each entry's bank from a layer and a bank predecode, for the two per-bank sums below
  localparam int unsigned LAYER_BANKS = 1 << LMC_BANK_W;

  logic [ENTRIES-1:0][BANKS-1:0] entry_onehot;

  for (genvar k = 0; k < ENTRIES; k++) begin : g_decode
    logic [LMC_LAYERS_MAX-1:0] layer_hot;
    logic [   LAYER_BANKS-1:0] bank_hot;

    always_comb begin
      for (int l = 0; l < LMC_LAYERS_MAX; l++) begin
        layer_hot[l] = entry_bank[k][LMC_BANK_IDX_W-1:LMC_BANK_W] == LMC_LAYER_W'(l);
      end
      for (int n = 0; n < LAYER_BANKS; n++) begin
        bank_hot[n] = entry_bank[k][LMC_BANK_W-1:0] == LMC_BANK_W'(n);
      end
      for (int l = 0; l < LMC_LAYERS_MAX; l++) begin
        for (int n = 0; n < LAYER_BANKS; n++) begin
          entry_onehot[k][l*LAYER_BANKS+n] = layer_hot[l] && bank_hot[n];
        end
      end
    end
  end

  // Sum the waiting conflicts and the queued hits of each bank. Only the bank state and the idle close read
  // these, so no entry waits for them.
  logic [BANKS-1:0] bank_waiting;

  always_comb begin
    bank_waiting = '0;
    hit_any_s0   = '0;
    for (int k = 0; k < ENTRIES; k++) begin
      bank_waiting |= entry_onehot[k] & {BANKS{conflict_class_ge[0][k]}};
      hit_any_s0 |= entry_onehot[k] & {BANKS{entry_hit[k]}};
    end
  end

  // Decode the banks of the commands in the issue register
  logic [BANKS-1:0] col_any_to_bank;
  logic [BANKS-1:0] col_to_bank;
  logic [BANKS-1:0] act_to_bank;

  always_comb begin
    logic jumped;
    col_any_to_bank = '0;
    act_to_bank     = '0;
    if (cmd_s1.col.valid) begin
      col_any_to_bank[{merged?3'b000 : cmd_s1.col.layer, cmd_s1.col.bank}] = 1'b1;
    end
    for (int p = 0; p < 2; p++) begin
      if (cmd_s1.row[p].valid && (cmd_s1.row[p].op == LMC_ROW_ACT)) begin
        act_to_bank[{merged?3'b000 : cmd_s1.row[p].layer, cmd_s1.row[p].bank}] = 1'b1;
      end
    end
    jumped = (cmd_s1.col_src == LMC_SRC_READ) ? rd_jump_q[cmd_s1.col_entry[RD_IDX_W-1:0]] :
                                                 wr_jump_q[cmd_s1.col_entry[WR_IDX_W-1:0]];
    col_to_bank = jumped ? col_any_to_bank : '0;
  end

  // Count the column commands to each bank that passed an older request for another row. The count restarts
  // whenever the bank is closed or has no waiting conflict in the current direction.
  logic [BANKS-1:0][5:0] served_q;
  logic [BANKS-1:0][5:0] served_d;
  logic [BANKS-1:0][5:0] served_step;
  logic [BANKS-1:0]      served_clear;
  logic [BANKS-1:0]      served_en;
  logic [BANKS-1:0]      full_if_waiting;
  logic [BANKS-1:0]      limit_full;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      served_step[b]     = (col_to_bank[b] && (served_q[b] != '1)) ? served_q[b] + 6'd1 : served_q[b];
      served_clear[b]    = !bank_all_open[b] || !bank_waiting[b];
      served_en[b]       = served_clear[b] || col_to_bank[b];
      served_d[b]        = served_clear[b] ? '0 : served_step[b];
      full_if_waiting[b] = !in_order && (hit_limit != '0) && bank_all_open[b] && (served_step[b] >= hit_limit);
      limit_full[b]      = bank_waiting[b] && full_if_waiting[b];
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

  assign row_used_d = bank_all_open & (row_used_q | col_any_to_bank);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_used_q <= '0;
    end else begin
      row_used_q <= row_used_d;
    end
  end

  // Keep each bank that reached its limit until its next ACT. QoS does not order the requests of such a bank,
  // so the ACT after the limit's precharge goes to the oldest request rather than back to a younger high-QoS
  // hit of the row just closed.
  logic [BANKS-1:0] limit_closed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_closed_q <= '0;
    end else begin
      limit_closed_q <= (limit_closed_q | limit_full) & ~act_to_bank;
    end
  end

  // Decide each entry from its same-bank peers. Hits keep the row while a hit ranks at least as high as every
  // waiting conflict, otherwise the hits are held and the precharge goes ahead. At the limit only the hits that
  // it does not hold keep the row. A row that has served no column command yet yields only to a conflict past
  // the age cap, because closing it for QoS alone would throw its activate away.
  logic              [ENTRIES-1:0] hit_free;
  lmc_sched_policy_t [ENTRIES-1:0] entry_policy;

  assign hit_free = entry_hit & entry_dir_valid & ~entry_jump;

  for (genvar k = 0; k < ENTRIES; k++) begin : g_entry
    logic [ENTRIES-1:0] same;
    logic [CLASSES-1:0] hit_ge;
    logic [CLASSES-1:0] conflict_ge;
    logic               conflict_any;
    logic               hit_other;
    logic               hit_free_any;
    logic               full;
    logic               outranked;
    logic               conflict_wins;

    // Gather the peers of the entry in both queues, itself included
    if (k < RD_ENTRIES) begin : g_rd
      assign same = {queue_sched_rw_same[k], queue_sched_rd_same[k]};
    end else begin : g_wr
      logic [RD_ENTRIES-1:0] same_rd;
      for (genvar i = 0; i < RD_ENTRIES; i++) begin : g_col
        assign same_rd[i] = queue_sched_rw_same[i][k-RD_ENTRIES];
      end
      assign same = {queue_sched_wr_same[k-RD_ENTRIES], same_rd};
    end

    // Reduce the peer terms
    always_comb begin
      for (int r = 0; r < CLASSES; r++) begin
        hit_ge[r]      = |(same & hit_class_ge[r]);
        conflict_ge[r] = |(same & conflict_class_ge[r]);
      end
      conflict_any = |(same & entry_conflict);
      hit_free_any = |(same & hit_free);

      // Leave the entry out of the auto-precharge hit term, which asks for another hit
      hit_other = |(same & entry_hit & ~(ENTRIES'(1) << k));
    end

    // Look up the state of the entry bank
    assign full = conflict_ge[0] && full_if_waiting[entry_bank[k]];
    assign outranked = |(conflict_ge & ~hit_ge);
    assign conflict_wins = (conflict_ge[2] && !hit_ge[2]) || (row_used_d[entry_bank[k]] && outranked);

    // Combine the policy bits
    assign entry_policy[k].col_hold = !in_order && conflict_wins;
    assign entry_policy[k].pre_veto = !in_order && !conflict_wins && (full ? hit_free_any : hit_ge[0]);
    assign entry_policy[k].auto_pre = conflict_any && !hit_other;
    assign entry_policy[k].limit_hold = entry_jump[k] && full;
    assign entry_policy[k].limit_closed = limit_closed_q[entry_bank[k]] || full;
  end

  assign rd_policy_s0 = entry_policy[RD_ENTRIES-1:0];
  assign wr_policy_s0 = entry_policy[ENTRIES-1:RD_ENTRIES];

endmodule

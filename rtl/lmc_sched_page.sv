// Scheduler page timers and bank holds

module lmc_sched_page
  import lmc_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    merged,
    input  logic           [               7:0]                     page_idle,
    input  lmc_cmd_issue_t                                          cmd_s1,
    input  logic           [ LMC_BANKS_MAX-1:0]                     bank_all_open,
    input  logic                                                    mode_change_s0,
    input  logic           [               1:0]                     idle_veto_s0,
    input  logic           [               1:0][LMC_BANK_IDX_W-1:0] idle_veto_bank_s0,
    input  logic           [               1:0]                     pre_hold_set_s0,
    input  logic           [               1:0][LMC_BANK_IDX_W-1:0] pre_hold_bank_s0,
    input  logic                                                    col_hold_set_s0,
    input  logic           [LMC_BANK_IDX_W-1:0]                     col_hold_bank_s0,
    output logic           [ LMC_BANKS_MAX-1:0]                     idle_expired_s0,
    output logic           [ LMC_BANKS_MAX-1:0]                     pre_hold_s0,
    output logic           [ LMC_BANKS_MAX-1:0]                     col_hold_s0
);

  logic [LMC_BANKS_MAX-1:0][7:0] idle_left_q;
  logic [LMC_BANKS_MAX-1:0]      idle_restart;
  logic [LMC_BANKS_MAX-1:0]      idle_left_en;
  logic [              7:0]      idle_load;
  logic [LMC_BANKS_MAX-1:0]      pre_hold_q;
  logic [LMC_BANKS_MAX-1:0]      col_hold_q;
  logic [LMC_BANKS_MAX-1:0]      pre_set;
  logic [LMC_BANKS_MAX-1:0]      col_set;
  logic [LMC_BANKS_MAX-1:0]      col_access;

  // Restart a timer on every access and on a vetoed idle close
  always_comb begin
    idle_restart = '0;
    for (int p = 0; p < 2; p++) begin
      if (cmd_s1.row[p].valid && (cmd_s1.row[p].op == LMC_ROW_ACT)) begin
        idle_restart[{merged?3'b000 : cmd_s1.row[p].layer, cmd_s1.row[p].bank}] = 1'b1;
      end
      if (idle_veto_s0[p]) begin
        idle_restart[idle_veto_bank_s0[p]] = 1'b1;
      end
    end
    if (cmd_s1.col.valid) begin
      idle_restart[{merged?3'b000 : cmd_s1.col.layer, cmd_s1.col.bank}] = 1'b1;
    end
  end

  // Count down from page_idle - 1, so a bank accessed in cycle k expires in cycle k + page_idle
  assign idle_load = (page_idle != '0) ? page_idle - 8'd1 : '0;

  always_comb begin
    for (int b = 0; b < LMC_BANKS_MAX; b++) begin
      idle_left_en[b] = idle_restart[b] || (idle_left_q[b] != '0);
    end
  end

  always_comb begin
    for (int b = 0; b < LMC_BANKS_MAX; b++) begin
      idle_expired_s0[b] = (page_idle != '0) && (idle_left_q[b] == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_left_q <= '0;
    end else begin
      for (int b = 0; b < LMC_BANKS_MAX; b++) begin
        if (idle_left_en[b]) begin
          idle_left_q[b] <= idle_restart[b] ? idle_load : idle_left_q[b] - 8'd1;
        end
      end
    end
  end

  // Track which banks hold back precharges or column commands. A column to a held bank releases its precharge
  // hold, so the veto is checked again once the hits it protected have gone.
  always_comb begin
    pre_set    = '0;
    col_set    = '0;
    col_access = '0;
    if (cmd_s1.col.valid) begin
      col_access[{merged?3'b000 : cmd_s1.col.layer, cmd_s1.col.bank}] = 1'b1;
    end
    for (int p = 0; p < 2; p++) begin
      if (pre_hold_set_s0[p]) begin
        pre_set[pre_hold_bank_s0[p]] = 1'b1;
      end
    end
    if (col_hold_set_s0) begin
      col_set[col_hold_bank_s0] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_hold_q <= '0;
      col_hold_q <= '0;
    end else begin
      for (int b = 0; b < LMC_BANKS_MAX; b++) begin
        if (mode_change_s0 || !bank_all_open[b]) begin
          pre_hold_q[b] <= 1'b0;
          col_hold_q[b] <= 1'b0;
        end else if (pre_set[b]) begin
          pre_hold_q[b] <= 1'b1;
          col_hold_q[b] <= 1'b0;
        end else if (col_set[b]) begin
          pre_hold_q[b] <= 1'b0;
          col_hold_q[b] <= 1'b1;
        end else if (col_access[b]) begin
          pre_hold_q[b] <= 1'b0;
        end
      end
    end
  end

  assign pre_hold_s0 = pre_hold_q;
  assign col_hold_s0 = col_hold_q;

endmodule

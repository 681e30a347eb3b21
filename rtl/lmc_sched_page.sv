// Scheduler page timers

module lmc_sched_page
  import lmc_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    merged,
    input  logic           [               7:0]                     page_idle,
    input  logic                                                    bank_sched_powerdown,
    input  lmc_cmd_issue_t                                          cmd_s1,
    output logic           [ LMC_BANKS_MAX-1:0]                     idle_expired_s0
);

  logic [LMC_BANKS_MAX-1:0][7:0] idle_left_q;
  logic [LMC_BANKS_MAX-1:0]      idle_restart;
  logic [LMC_BANKS_MAX-1:0]      idle_left_en;
  logic [              7:0]      idle_load;

  // Restart a timer on every access
  always_comb begin
    idle_restart = '0;
    for (int p = 0; p < 2; p++) begin
      if (cmd_s1.row[p].valid && (cmd_s1.row[p].op == LMC_ROW_ACT)) begin
        idle_restart[{merged?3'b000 : cmd_s1.row[p].layer, cmd_s1.row[p].bank}] = 1'b1;
      end
    end
    if (cmd_s1.col.valid) begin
      idle_restart[{merged?3'b000 : cmd_s1.col.layer, cmd_s1.col.bank}] = 1'b1;
    end
  end

  // Count down from page_idle - 1, so a bank accessed in cycle k expires in cycle k + page_idle
  assign idle_load = (page_idle != '0) ? page_idle - 8'd1 : '0;

  // Hold every timer from the cycle after PDE to the PDX cycle
  always_comb begin
    for (int b = 0; b < LMC_BANKS_MAX; b++) begin
      idle_left_en[b] = idle_restart[b] || ((idle_left_q[b] != '0) && !bank_sched_powerdown);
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

endmodule

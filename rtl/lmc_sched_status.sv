// Scheduler idle and quiesce status

module lmc_sched_status
  import lmc_pkg::*;
  import lmc_bank_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  lmc_cfg_t       cfg,
    input  lmc_cmd_issue_t cmd_s1,
    input  logic           col_next_s0,
    input  logic           queue_busy_s0,
    input  logic           quiesce_s0,
    input  logic           bank_all_closed,
    input  logic           cmd_empty_s1,
    output logic           sched_pwr_idle,
    output logic           sched_all_quiesced
);

  lmc_timing_t timing;
  logic        merged;

  assign timing = cfg.timing[cfg.timing_sel];
  assign merged = cfg.boot.merged;

  // Count every cycle that carries a beat of the burst
  logic [3:0] burst_span;

  assign burst_span = lmc_bank_burst_span(cfg.boot.layers_log2, merged, timing.half_rate) + 4'd1;

  // Count two more cycles for the PHY capture and completion
  logic [7:0] inflight_q;
  logic [7:0] inflight_load;
  logic [7:0] inflight_d;
  logic       pwr_idle_q;

  always_comb begin
    inflight_load = 8'((cmd_s1.col.write ? timing.wl : timing.rl)) + 8'(burst_span) + 8'd2;
    inflight_d    = (inflight_q != '0) ? inflight_q - 8'd1 : '0;
    if (cmd_s1.col.valid && (inflight_load > inflight_d)) begin
      inflight_d = inflight_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
      pwr_idle_q <= 1'b0;
    end else begin
      inflight_q <= inflight_d;
      pwr_idle_q <= !queue_busy_s0 && !col_next_s0 && (inflight_d == '0);
    end
  end

  assign sched_pwr_idle     = pwr_idle_q;
  assign sched_all_quiesced = quiesce_s0 && bank_all_closed && cmd_empty_s1 && (inflight_q == '0);

endmodule

// Performance and error counters

module lmc_regs_counters
  import lmc_pkg::*;
  import lmc_regs_pkg::*;
(
  input  logic                                      clk,
  input  logic                                      rst_n,
  input  lmc_regs_count_sel_t                       regs_counters_sel,
  input  logic                                      regs_counters_clear,
  input  logic [LMC_LAYERS_MAX-1:0][2:0]            slot_regs_data_slots,
  input  logic [2:0]                                slot_regs_total_slots,
  input  logic [6:0]                                queue_regs_rd_count,
  input  logic [6:0]                                queue_regs_wr_count,
  input  lmc_err_event_t [ERR_SOURCES-1:0]          regs_counters_err_q,
  input  logic [1:0]                                regs_counters_decerr_q,
  output logic [31:0]                               counters_regs_rdata
);

  localparam int unsigned OCC_W = 7;

  logic [LMC_LAYERS_MAX-1:0][2:0]  data_slots_q;
  logic [2:0]                      total_slots_q;
  logic [OCC_W-1:0]                rd_count_q;
  logic [OCC_W-1:0]                wr_count_q;

  logic [31:0]                     cycles_q;
  logic [31:0]                     slots_q;
  logic [31:0]                     rd_sum_q;
  logic [31:0]                     wr_sum_q;
  logic [OCC_W-1:0]                rd_max_q;
  logic [OCC_W-1:0]                wr_max_q;
  logic [LMC_LAYERS_MAX-1:0][31:0] slot_data_q;
  logic [ERR_COUNTS-1:0][31:0]     err_count_q;
  logic [ERR_COUNTS-1:0][1:0]      err_step;
  logic                            clear;

  assign clear = regs_counters_clear;

  // Register the inputs ahead of the adders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_slots_q  <= '0;
      total_slots_q <= '0;
      rd_count_q    <= '0;
      wr_count_q    <= '0;
    end else begin
      data_slots_q  <= slot_regs_data_slots;
      total_slots_q <= slot_regs_total_slots;
      rd_count_q    <= queue_regs_rd_count;
      wr_count_q    <= queue_regs_wr_count;
    end
  end

  // Count events of each kind, one per source and up to two DECERR
  always_comb begin
    err_step = '0;
    for (int kind = 0; kind < ERR_DECERR; kind++) begin
      for (int src = 0; src < ERR_SOURCES; src++) begin
        if (regs_counters_err_q[src].valid && regs_counters_err_q[src].kind == lmc_err_kind_e'(kind + 1)) begin
          err_step[kind] = err_step[kind] + 2'd1;
        end
      end
    end
    err_step[ERR_DECERR] = regs_counters_decerr_q;
  end

  // A clear restarts every counter from this cycle's step, so an event in
  // the clear cycle is still counted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= '0;
    end else begin
      cycles_q <= clear ? 32'd1 : lmc_regs_sat_add(cycles_q, 32'd1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_q <= '0;
    end else if (clear || total_slots_q != '0) begin
      slots_q <= lmc_regs_sat_add(clear ? '0 : slots_q, 32'(total_slots_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_sum_q <= '0;
      rd_max_q <= '0;
    end else if (clear || rd_count_q != '0) begin
      rd_sum_q <= lmc_regs_sat_add(clear ? '0 : rd_sum_q, 32'(rd_count_q));
      rd_max_q <= (clear || rd_count_q > rd_max_q) ? rd_count_q : rd_max_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_sum_q <= '0;
      wr_max_q <= '0;
    end else if (clear || wr_count_q != '0) begin
      wr_sum_q <= lmc_regs_sat_add(clear ? '0 : wr_sum_q, 32'(wr_count_q));
      wr_max_q <= (clear || wr_count_q > wr_max_q) ? wr_count_q : wr_max_q;
    end
  end

  for (genvar layer = 0; layer < LMC_LAYERS_MAX; layer++) begin : g_slot_data
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_data_q[layer] <= '0;
      end else if (clear || data_slots_q[layer] != '0) begin
        slot_data_q[layer] <= lmc_regs_sat_add(clear ? '0 : slot_data_q[layer], 32'(data_slots_q[layer]));
      end
    end
  end

  for (genvar kind = 0; kind < ERR_COUNTS; kind++) begin : g_err_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        err_count_q[kind] <= '0;
      end else if (clear || err_step[kind] != '0) begin
        err_count_q[kind] <= lmc_regs_sat_add(clear ? '0 : err_count_q[kind], 32'(err_step[kind]));
      end
    end
  end

  // Read back
  always_comb begin
    counters_regs_rdata = '0;
    if (regs_counters_sel.perf[PERF_CYCLES]) counters_regs_rdata |= cycles_q;
    if (regs_counters_sel.perf[PERF_SLOTS]) counters_regs_rdata |= slots_q;
    if (regs_counters_sel.perf[PERF_RD_OCC]) counters_regs_rdata |= {9'b0, rd_max_q, 9'b0, rd_count_q};
    if (regs_counters_sel.perf[PERF_WR_OCC]) counters_regs_rdata |= {9'b0, wr_max_q, 9'b0, wr_count_q};
    if (regs_counters_sel.perf[PERF_RD_OCC_SUM]) counters_regs_rdata |= rd_sum_q;
    if (regs_counters_sel.perf[PERF_WR_OCC_SUM]) counters_regs_rdata |= wr_sum_q;
    for (int layer = 0; layer < LMC_LAYERS_MAX; layer++) begin
      if (regs_counters_sel.slot_data[layer]) counters_regs_rdata |= slot_data_q[layer];
    end
    for (int kind = 0; kind < ERR_COUNTS; kind++) begin
      if (regs_counters_sel.err[kind]) counters_regs_rdata |= err_count_q[kind];
    end
  end

endmodule

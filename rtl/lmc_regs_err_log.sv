// Error log queue

module lmc_regs_err_log
  import lmc_pkg::*;
  import lmc_regs_pkg::*;
#(
  parameter int unsigned DEPTH = LMC_ERR_LOG_ENTRIES
) (
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic [LOG_REGS-1:0]              regs_log_sel,
  input  logic                             regs_log_pop,
  input  logic                             regs_log_reset,
  input  lmc_err_event_t [ERR_SOURCES-1:0] regs_log_err_q,
  output logic [31:0]                      log_regs_rdata,
  output logic                             log_regs_ce,
  output logic                             log_regs_ue,
  output logic                             log_regs_phy,
  output logic                             log_regs_overflow
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    lmc_err_kind_e        kind;
    logic [LMC_WORDS-1:0] words;
    lmc_dram_addr_t       addr;
  } log_entry_t;

  log_entry_t [DEPTH-1:0]       entry_q;
  logic [PTR_W-1:0]             head_q;
  logic [CNT_W-1:0]             count_q;
  logic                         overflow_q;

  logic                         pop_take;
  logic [PTR_W-1:0]             base_head;
  logic [CNT_W-1:0]             base_count;
  logic [CNT_W-1:0]             free;
  logic [ERR_SOURCES-1:0][1:0]  rank;
  logic [ERR_SOURCES-1:0]       accept;
  logic [ERR_SOURCES-1:0]       drop;
  logic [ERR_SOURCES-1:0][PTR_W-1:0] slot;
  logic [CNT_W-1:0]             count_d;
  logic [DEPTH-1:0]             entry_we;
  log_entry_t [DEPTH-1:0]       entry_d;
  log_entry_t                   head_entry;
  logic                         head_valid;

  if (DEPTH != (1 << PTR_W)) begin : g_depth_check
    $error("error log depth must be a power of two");
  end

  // Pop and reset act first, so the events of the same cycle see their result
  assign pop_take   = regs_log_pop && count_q != '0;
  assign base_count = regs_log_reset ? '0 : count_q - CNT_W'(pop_take);
  assign base_head  = head_q + PTR_W'(pop_take);
  assign free       = CNT_W'(DEPTH) - base_count;

  // Rank the events of this cycle in source order and place the ones that fit
  always_comb begin
    count_d = base_count;
    for (int src = 0; src < ERR_SOURCES; src++) begin
      rank[src] = '0;
      for (int older = 0; older < src; older++) begin
        rank[src] = rank[src] + 2'(regs_log_err_q[older].valid);
      end
      accept[src] = regs_log_err_q[src].valid && CNT_W'(rank[src]) < free;
      drop[src]   = regs_log_err_q[src].valid && !accept[src];
      slot[src]   = base_head + PTR_W'(base_count) + PTR_W'(rank[src]);
      count_d     = count_d + CNT_W'(accept[src]);
    end
  end

  always_comb begin
    entry_we = '0;
    entry_d  = entry_q;
    for (int src = 0; src < ERR_SOURCES; src++) begin
      if (accept[src]) begin
        entry_we[slot[src]] = 1'b1;
        entry_d[slot[src]]  = '{
          kind: regs_log_err_q[src].kind,
          words: regs_log_err_q[src].words,
          addr: regs_log_err_q[src].addr
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q     <= '0;
      count_q    <= '0;
      overflow_q <= 1'b0;
    end else begin
      head_q     <= base_head;
      count_q    <= count_d;
      overflow_q <= (overflow_q && !regs_log_reset) || (drop != '0);
    end
  end

  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q[index] <= '0;
      end else if (entry_we[index]) begin
        entry_q[index] <= entry_d[index];
      end
    end
  end

  // Interrupt events, raised whether or not the log had room
  always_comb begin
    log_regs_ce  = 1'b0;
    log_regs_ue  = 1'b0;
    log_regs_phy = 1'b0;
    for (int src = 0; src < ERR_SOURCES; src++) begin
      if (regs_log_err_q[src].valid) begin
        log_regs_ce  |= regs_log_err_q[src].kind inside {LMC_ERR_CE, LMC_ERR_SCRUB_CE};
        log_regs_ue  |= regs_log_err_q[src].kind inside {LMC_ERR_UE, LMC_ERR_SCRUB_UE, LMC_ERR_POISON};
        log_regs_phy |= regs_log_err_q[src].kind == LMC_ERR_PHY;
      end
    end
  end

  assign log_regs_overflow = drop != '0;

  // Head entry, zero while the log is empty
  assign head_valid = count_q != '0;
  assign head_entry = head_valid ? entry_q[head_q] : '0;

  always_comb begin
    log_regs_rdata = '0;
    if (regs_log_sel[LOG_STATUS]) begin
      log_regs_rdata[8]         |= overflow_q;
      log_regs_rdata[CNT_W-1:0] |= count_q;
    end
    if (regs_log_sel[LOG_INFO]) begin
      log_regs_rdata[2:0]  |= head_entry.kind;
      log_regs_rdata[15:8] |= head_entry.words;
    end
    if (regs_log_sel[LOG_ADDR]) begin
      log_regs_rdata[2:0]  |= head_entry.addr.layer;
      log_regs_rdata[7:4]  |= {head_entry.addr.bank_group, head_entry.addr.bank};
      log_regs_rdata[13:8] |= head_entry.addr.col;
    end
    if (regs_log_sel[LOG_ROW]) begin
      log_regs_rdata[15:0] |= head_entry.addr.row;
    end
  end

endmodule

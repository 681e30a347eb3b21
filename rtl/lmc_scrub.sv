// Patrol scrub

module lmc_scrub
  import lmc_pkg::*;
(
  input logic            clk,
  input logic            rst_n,
  input lmc_cfg_t        cfg,
  input logic            init_all_done,
  output lmc_int_req_t   scrub_map_req,
  output logic           scrub_map_valid,
  input logic            map_scrub_ready,
  input lmc_rd_cpl_t     slot_all_cpl,
  input lmc_dram_addr_t  slot_scrub_addr,
  input lmc_rd_fwd_t     queue_all_fwd,
  output lmc_err_event_t scrub_regs_err,
  output logic           scrub_seq_idle
);

  typedef enum logic [1:0] {
    SCRUB_IDLE = 2'd0,
    SCRUB_READ = 2'd1,
    SCRUB_WAIT = 2'd2,
    SCRUB_WB   = 2'd3
  } lmc_scrub_state_e;

  localparam int unsigned WORD_BYTES = LMC_WORD_BITS / 8;

  lmc_scrub_state_e          state_q;
  lmc_scrub_state_e          state_d;
  logic [LMC_BLOCK_W-1:0]    block_q;
  logic [LMC_BLOCK_W-1:0]    block_next;
  logic [LMC_BLOCK_W-1:0]    launch_block;
  logic                      block_en;
  logic [19:0]               timer_q;
  logic                      timer_en;
  logic [19:0]               timer_d;
  logic                      launch;
  logic                      line_done;
  logic                      cpl_take;
  logic                      fwd_take;
  logic [LMC_WORDS-1:0]      wb_words;
  logic [LMC_WORDS-1:0]      wb_words_q;
  logic [LMC_LINE_BITS-1:0]  wb_data_q;
  lmc_err_event_t            err_q;
  lmc_err_event_t            err_d;

  // A block is in range when no bit at or above the capacity is set
  function automatic logic in_range(input logic [LMC_BLOCK_W-1:0]     block,
                                    input logic [LMC_BLOCK_SEL_W-1:0] capacity_log2);
    logic [LMC_BLOCK_W:0] limit;
    limit = (LMC_BLOCK_W + 1)'(1) << capacity_log2;
    return (capacity_log2 > LMC_BLOCK_SEL_W'(LMC_BLOCK_W)) || ({1'b0, block} < limit);
  endfunction

  // Take the answer to the one outstanding scrub read
  assign cpl_take  = state_q == SCRUB_WAIT && slot_all_cpl.valid && slot_all_cpl.tag.kind == LMC_RET_SCRUB;
  assign fwd_take  = state_q == SCRUB_WAIT && queue_all_fwd.valid && queue_all_fwd.tag.kind == LMC_RET_SCRUB;
  assign wb_words  = slot_all_cpl.phy_error ? '0 : (slot_all_cpl.corrected & ~slot_all_cpl.uncorrectable);
  assign launch    = state_q == SCRUB_IDLE && init_all_done && cfg.scrub.enable && timer_q == '0;
  assign line_done = fwd_take || (cpl_take && wb_words == '0)
                     || (state_q == SCRUB_WB && map_scrub_ready);

  // Scrub line state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SCRUB_IDLE: begin
        if (launch) begin
          state_d = SCRUB_READ;
        end
      end
      SCRUB_READ: begin
        if (map_scrub_ready) begin
          state_d = SCRUB_WAIT;
        end
      end
      SCRUB_WAIT: begin
        if (cpl_take && wb_words != '0) begin
          state_d = SCRUB_WB;
        end else if (line_done) begin
          state_d = SCRUB_IDLE;
        end
      end
      SCRUB_WB: begin
        if (map_scrub_ready) begin
          state_d = SCRUB_IDLE;
        end
      end
      default: begin
        state_d = SCRUB_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SCRUB_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Report no line in flight to the sequencer
  // A line counts from its read request until its write-back has left for the
  // request pipeline, so an address-map commit never falls between the two.
  assign scrub_seq_idle = state_q == SCRUB_IDLE;

  // Interval timer, restarted by every read
  always_comb begin
    timer_en = 1'b0;
    timer_d  = timer_q;
    if (launch) begin
      timer_en = 1'b1;
      timer_d  = cfg.scrub.interval;
    end else if (timer_q != '0) begin
      timer_en = 1'b1;
      timer_d  = timer_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (timer_en) begin
      timer_q <= timer_d;
    end
  end

  // Walk the block addresses below the capacity
  // A capacity lowered by a commit can leave the pointer out of range, so it
  // is checked again at every launch.
  assign launch_block = in_range(block_q, cfg.map.capacity_log2) ? block_q : '0;
  assign block_next   = in_range(block_q + 1'b1, cfg.map.capacity_log2) ? block_q + 1'b1 : '0;
  assign block_en     = launch || line_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q <= '0;
    end else if (block_en) begin
      block_q <= launch ? launch_block : block_next;
    end
  end

  // Keep the corrected line for its write-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_words_q <= '0;
    end else if (cpl_take) begin
      wb_words_q <= wb_words;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_take) begin
      wb_data_q <= slot_all_cpl.data;
    end
  end

  // Build the read or the write-back
  always_comb begin
    scrub_map_req       = '0;
    scrub_map_req.block = block_q;
    if (state_q == SCRUB_WB) begin
      scrub_map_req.kind = LMC_REQ_SCRUB_WB;
      scrub_map_req.data = wb_data_q;
      for (int word = 0; word < LMC_WORDS; word++) begin
        scrub_map_req.strb[word*WORD_BYTES+:WORD_BYTES] = {WORD_BYTES{wb_words_q[word]}};
      end
    end else begin
      scrub_map_req.kind = LMC_REQ_SCRUB_RD;
    end
  end

  assign scrub_map_valid = (state_q == SCRUB_READ) || (state_q == SCRUB_WB);

  // Report one event per line, uncorrectable ahead of corrected
  // A burst with a PHY error is logged by the slot engine and not here, and a
  // word holding the poison pattern is already known, so it is not logged.
  logic [LMC_WORDS-1:0] ue_words;

  assign ue_words = slot_all_cpl.uncorrectable & ~slot_all_cpl.poisoned;

  always_comb begin
    err_d = '0;
    if (cpl_take && !slot_all_cpl.phy_error) begin
      err_d.addr = slot_scrub_addr;
      if (ue_words != '0) begin
        err_d.valid = 1'b1;
        err_d.kind  = LMC_ERR_SCRUB_UE;
        err_d.words = ue_words;
      end else if (slot_all_cpl.corrected != '0) begin
        err_d.valid = 1'b1;
        err_d.kind  = LMC_ERR_SCRUB_CE;
        err_d.words = slot_all_cpl.corrected;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else if (err_d.valid || err_q.valid) begin
      err_q <= err_d;
    end
  end

  assign scrub_regs_err = err_q;

  // Fields the scrubber does not look at
  logic unused_inputs;
  assign unused_inputs = ^{cfg, slot_all_cpl.tag.index, queue_all_fwd.tag.index,
                           queue_all_fwd.resp, queue_all_fwd.poison, queue_all_fwd.data};

endmodule

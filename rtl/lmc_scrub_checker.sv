// Patrol scrub assertions

module lmc_scrub_checker
  import lmc_pkg::*;
(
  input logic            clk,
  input logic            rst_n,
  input lmc_cfg_t        cfg,
  input logic            init_all_done,
  input lmc_int_req_t    scrub_map_req,
  input logic            scrub_map_valid,
  input logic            map_scrub_ready,
  input lmc_rd_cpl_t     slot_all_cpl,
  input lmc_dram_addr_t  slot_scrub_addr,
  input lmc_rd_fwd_t     queue_all_fwd,
  input lmc_err_event_t  scrub_regs_err,
  input logic            scrub_seq_idle,
  input logic [1:0]      state_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // State that may take the answer to a scrub read
  localparam logic [1:0] SCRUB_WAIT = 2'd2;

  localparam int unsigned WORD_BYTES = LMC_WORD_BITS / 8;

  logic                   is_wb;
  logic                   whole_words;
  logic [LMC_BLOCK_W:0]   block_limit;

  assign is_wb       = scrub_map_req.kind == LMC_REQ_SCRUB_WB;
  assign block_limit = (cfg.map.capacity_log2 > LMC_BLOCK_SEL_W'(LMC_BLOCK_W))
                       ? '1 : ((LMC_BLOCK_W + 1)'(1) << cfg.map.capacity_log2);

  always_comb begin
    whole_words = 1'b1;
    for (int word = 0; word < LMC_WORDS; word++) begin
      if (scrub_map_req.strb[word*WORD_BYTES+:WORD_BYTES] != '0
          && scrub_map_req.strb[word*WORD_BYTES+:WORD_BYTES] != '1) begin
        whole_words = 1'b0;
      end
    end
  end

  // Request handshake
  a_req_held: assert property (scrub_map_valid && !map_scrub_ready
                               |=> scrub_map_valid && $stable(scrub_map_req));
  a_req_kind: assert property (scrub_map_valid
                               |-> scrub_map_req.kind inside {LMC_REQ_SCRUB_RD, LMC_REQ_SCRUB_WB}
                                   && !scrub_map_req.use_dram_addr && scrub_map_req.poison == '0);
  a_after_init: assert property (scrub_map_valid |-> init_all_done);
  a_read_range: assert property (scrub_map_valid && !is_wb && !$past(scrub_map_valid)
                                 |-> {1'b0, scrub_map_req.block} < $past(block_limit));

  // Write-backs carry whole corrected words only
  a_wb_words: assert property (scrub_map_valid && is_wb |-> whole_words && scrub_map_req.strb != '0);
  a_read_no_strb: assert property (scrub_map_valid && !is_wb |-> scrub_map_req.strb == '0);

  // One scrub read outstanding, answered only while it waits
  a_cpl_owner: assert property (slot_all_cpl.valid && slot_all_cpl.tag.kind == LMC_RET_SCRUB
                                |-> state_q == SCRUB_WAIT);
  a_fwd_owner: assert property (queue_all_fwd.valid && queue_all_fwd.tag.kind == LMC_RET_SCRUB
                                |-> state_q == SCRUB_WAIT);

  // Error events
  a_err_kind: assert property (scrub_regs_err.valid
                               |-> scrub_regs_err.kind inside {LMC_ERR_SCRUB_CE, LMC_ERR_SCRUB_UE}
                                   && scrub_regs_err.words != '0);
  a_err_pulse: assert property (scrub_regs_err.valid |=> !scrub_regs_err.valid);
  a_err_addr: assert property (scrub_regs_err.valid |-> scrub_regs_err.addr == $past(slot_scrub_addr));

  // Idle flag for the commit point
  a_idle_request: assert property (scrub_map_valid |-> !scrub_seq_idle);
  a_idle_wait: assert property (state_q == SCRUB_WAIT |-> !scrub_seq_idle);

  a_known: assert property (!$isunknown({scrub_map_valid, scrub_regs_err.valid, scrub_seq_idle}));

endmodule

bind lmc_scrub lmc_scrub_checker u_checker (
    .*,
    .state_q(2'(state_q))
);

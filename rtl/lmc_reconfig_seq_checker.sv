// Reconfiguration sequencer assertions

module lmc_reconfig_seq_checker
  import lmc_pkg::*;
(
  input logic                                  clk,
  input logic                                  rst_n,
  input lmc_cfg_t                              cfg,
  input logic                                  init_all_done,
  input lmc_commit_req_t                       regs_seq_commit,
  input logic                                  seq_regs_commit_apply,
  input logic                                  seq_regs_busy,
  input lmc_spare_wr_t                         regs_seq_spare_start,
  input logic                                  seq_regs_spare_done,
  input logic                                  host_seq_idle,
  input logic                                  map_seq_idle,
  input logic                                  queue_seq_empty,
  input logic                                  scrub_seq_idle,
  input logic                                  seq_host_hold,
  input logic                                  seq_sched_quiesce,
  input lmc_row_cmd_t                          seq_sched_cmd,
  input logic                                  sched_seq_ready,
  input logic                                  bank_pwr_powerdown,
  input logic                                  bank_pwr_selfrefresh,
  input logic                                  seq_pwr_block,
  input logic                                  init_seq_training,
  input logic                                  seq_init_switch,
  input logic                                  phy_rate_req,
  input logic                                  phy_rate_half,
  input logic                                  phy_seq_rate_ack,
  input lmc_int_req_t                          seq_map_copy_req,
  input logic                                  seq_map_copy_valid,
  input logic                                  map_seq_copy_ready,
  input lmc_copy_window_t                      seq_map_copy_window,
  input lmc_spare_wr_t                         seq_map_spare_wr,
  input lmc_rd_cpl_t                           slot_all_cpl,
  input lmc_rd_fwd_t                           queue_all_fwd,
  input logic [LMC_COPY_SLOTS-1:0][2:0]        copy_slot_state
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Copy slot state that may take a returning line
  localparam logic [2:0] SLOT_WAIT = 3'd3;

  // Commit point
  a_apply_pending: assert property (seq_regs_commit_apply |-> regs_seq_commit.valid);
  a_apply_pulse: assert property (seq_regs_commit_apply |=> !seq_regs_commit_apply);
  a_apply_map: assert property (seq_regs_commit_apply && regs_seq_commit.map_change
                                |-> seq_host_hold && host_seq_idle && map_seq_idle
                                    && queue_seq_empty && scrub_seq_idle && !seq_map_copy_valid);
  a_apply_switch: assert property (seq_regs_commit_apply && regs_seq_commit.switch_set
                                   |-> init_all_done && bank_pwr_selfrefresh && seq_sched_quiesce
                                       && seq_pwr_block && !phy_rate_req
                                       && phy_rate_half == cfg.timing[regs_seq_commit.new_set].half_rate);
  a_apply_plain: assert property (regs_seq_commit.valid && !seq_regs_busy && !regs_seq_commit.map_change
                                  && !regs_seq_commit.switch_set |-> seq_regs_commit_apply);
  // A switch is taken up only in a cycle after one with no training flagged, and stays flagged to its end
  a_switch_after_training: assert property ($rose(seq_init_switch) |-> !$past(init_seq_training));
  a_switch_flag: assert property (seq_sched_quiesce |-> seq_init_switch);
  a_busy: assert property (seq_host_hold || seq_sched_quiesce |-> seq_regs_busy);

  // Maintenance commands and the rate handshake
  a_cmd_ops: assert property (seq_sched_cmd.valid
                              |-> seq_sched_cmd.op inside {LMC_ROW_SRE, LMC_ROW_SRX, LMC_ROW_MRW}
                                  && seq_sched_cmd.all_layers);
  a_cmd_quiesced: assert property (seq_sched_cmd.valid |-> seq_sched_quiesce && seq_pwr_block);
  a_cmd_held: assert property (seq_sched_cmd.valid && !sched_seq_ready && !phy_seq_rate_ack
                               |=> seq_sched_cmd.valid && $stable(seq_sched_cmd));

  // SRE only on an awake stack and SRX only in self-refresh, since no other
  // unit may leave a state the sequencer entered
  a_sre_awake: assert property (seq_sched_cmd.valid && seq_sched_cmd.op == LMC_ROW_SRE
                                |-> !bank_pwr_powerdown && !bank_pwr_selfrefresh);
  a_srx_asleep: assert property (seq_sched_cmd.valid && seq_sched_cmd.op == LMC_ROW_SRX
                                 |-> bank_pwr_selfrefresh);

  // Presented command accepted within a bound
  // The longest legal wait is one all-bank refresh ahead of SRE, tCKESR ahead
  // of SRX, or tXS and tMRD ahead of an MRW. Both sets count because the
  // active set changes inside self-refresh, and the margin covers the drain
  // and refused cycles.
  localparam int unsigned ACCEPT_MARGIN = 256;

  logic [15:0] accept_wait_q;
  logic [15:0] accept_bound;

  always_comb begin
    accept_bound = 16'(ACCEPT_MARGIN);
    for (int set = 0; set < 2; set++) begin
      accept_bound = accept_bound + 16'(cfg.timing[set].t_rfcab) + 16'(cfg.timing[set].t_ckesr)
                     + 16'(cfg.timing[set].t_xs) + 16'(cfg.timing[set].t_mrd);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_wait_q <= '0;
    end else if (!seq_sched_cmd.valid || sched_seq_ready) begin
      accept_wait_q <= '0;
    end else if (accept_wait_q != '1) begin
      accept_wait_q <= accept_wait_q + 16'd1;
    end
  end

  a_cmd_accept_bound: assert property (accept_wait_q <= accept_bound)
    else $error("sequencer command %0d presented for %0d cycles", seq_sched_cmd.op, accept_wait_q);

  a_rate_held: assert property (phy_rate_req && !phy_seq_rate_ack |=> phy_rate_req && $stable(phy_rate_half));
  a_rate_in_sr: assert property (phy_rate_req |-> bank_pwr_selfrefresh && seq_sched_quiesce && seq_pwr_block);
  a_rate_drop: assert property (phy_rate_req && phy_seq_rate_ack |=> !phy_rate_req);

  // Copy requests and the swap
  a_copy_held: assert property (seq_map_copy_valid && !map_seq_copy_ready
                                |=> seq_map_copy_valid && $stable(seq_map_copy_req));
  a_copy_kind: assert property (seq_map_copy_valid
                                |-> seq_map_copy_req.kind inside {LMC_REQ_COPY_RD, LMC_REQ_COPY_WR}
                                    && seq_map_copy_req.use_dram_addr
                                    && seq_map_copy_req.tag < LMC_TAG_IDX_W'(LMC_COPY_SLOTS));
  a_copy_rows: assert property (seq_map_copy_valid
                                |-> seq_map_copy_req.dram_addr.row
                                    == (seq_map_copy_req.kind == LMC_REQ_COPY_WR
                                        ? seq_map_copy_window.spare_row : seq_map_copy_window.row));
  a_copy_active: assert property (seq_map_copy_valid |-> seq_map_copy_window.active);
  a_window_order: assert property (seq_map_copy_window.active && $past(seq_map_copy_window.active)
                                   |-> seq_map_copy_window.next_col >= $past(seq_map_copy_window.next_col));
  a_swap_last: assert property (seq_map_spare_wr.valid
                                |-> seq_map_copy_valid && map_seq_copy_ready
                                    && seq_map_copy_req.kind == LMC_REQ_COPY_WR
                                    && seq_map_copy_req.dram_addr.col == '1
                                    && seq_map_spare_wr.entry.valid);
  a_swap_done: assert property (seq_map_spare_wr.valid |=> seq_regs_spare_done && !seq_map_copy_window.active);
  a_start_idle: assert property (regs_seq_spare_start.valid |-> !seq_map_copy_window.active);

  // Every returning copy line has a slot waiting for it
  a_cpl_owner: assert property (slot_all_cpl.valid && slot_all_cpl.tag.kind == LMC_RET_COPY
                                |-> slot_all_cpl.tag.index < LMC_TAG_IDX_W'(LMC_COPY_SLOTS)
                                    && copy_slot_state[slot_all_cpl.tag.index[1:0]] == SLOT_WAIT);
  a_fwd_owner: assert property (queue_all_fwd.valid && queue_all_fwd.tag.kind == LMC_RET_COPY
                                |-> queue_all_fwd.tag.index < LMC_TAG_IDX_W'(LMC_COPY_SLOTS)
                                    && copy_slot_state[queue_all_fwd.tag.index[1:0]] == SLOT_WAIT);

  // Known outputs out of reset
  a_known: assert property (!$isunknown({seq_regs_commit_apply, seq_regs_busy, seq_host_hold,
                                         seq_sched_quiesce, seq_sched_cmd.valid, seq_pwr_block,
                                         phy_rate_req, phy_rate_half, seq_map_copy_valid,
                                         seq_map_spare_wr.valid, seq_regs_spare_done}));

endmodule

bind lmc_reconfig_seq lmc_reconfig_seq_checker u_checker (
  .copy_slot_state (u_copy.slot_state_q),
  .*
);

// PHY interface assertions

module lmc_phy_if_checker
  import lmc_pkg::*;
(
  input logic                                     clk,
  input logic                                     rst_n,
  input lmc_cfg_t                                 cfg,
  input lmc_cmd_issue_t                           sched_all_cmd,
  input logic [1:0]                               phy_row_valid,
  input logic [1:0][3:0]                          phy_row_op,
  input logic [1:0][LMC_ROW_W-1:0]                phy_row_addr,
  input logic                                     phy_col_valid,
  input logic                                     phy_col_write,
  input logic [LMC_COL_W-1:0]                     phy_col_addr,
  input logic [LMC_LANES-1:0]                     phy_wr_valid,
  input logic [LMC_LANES-1:0][LMC_BEAT_BITS-1:0]  phy_rd_data,
  input logic [LMC_LANES-1:0]                     phy_rd_valid,
  input lmc_beat_t [LMC_LANES-1:0]                phy_slot_rd_beat,
  input lmc_row_cmd_t                             init_sched_cmd,
  input logic                                     sched_init_ready,
  input logic                                     init_sched_quiesce,
  input logic                                     init_all_done,
  input logic                                     bank_pwr_powerdown,
  input logic                                     bank_pwr_selfrefresh,
  input logic                                     seq_init_switch,
  input logic                                     init_host_open,
  input logic                                     phy_train_req,
  input logic                                     phy_train_done,
  input logic                                     phy_retrain_ack,
  input logic                                     phy_retrain_done,
  input logic                                     phy_rate_ack,
  input logic                                     phy_seq_rate_ack,
  input logic                                     cmd_open_q,
  input logic                                     init_started_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [1:0] sched_row_valid;
  logic       init_running;

  assign sched_row_valid = {sched_all_cmd.row[1].valid, sched_all_cmd.row[0].valid};
  assign init_running    = cmd_open_q && !init_all_done;

  // Pins follow the scheduler register
  a_row_pass: assert property (cmd_open_q |-> phy_row_valid == sched_row_valid
                                              && phy_row_op[0] == sched_all_cmd.row[0].op
                                              && phy_row_op[1] == sched_all_cmd.row[1].op
                                              && phy_row_addr[0] == sched_all_cmd.row[0].row
                                              && phy_row_addr[1] == sched_all_cmd.row[1].row);
  a_col_pass: assert property (cmd_open_q |-> phy_col_valid == sched_all_cmd.col.valid
                                              && phy_col_write == sched_all_cmd.col.write
                                              && phy_col_addr == sched_all_cmd.col.col);

  // Nothing is issued before the stack is ready, so nothing is dropped
  a_no_early_cmd: assert property (!cmd_open_q |-> sched_row_valid == '0 && !sched_all_cmd.col.valid);
  a_no_early_pins: assert property (!cmd_open_q |-> phy_row_valid == '0 && !phy_col_valid
                                                    && phy_wr_valid == '0);

  // Only mode-register writes and the closing refresh during initialization
  a_init_row_ops: assert property (init_running && phy_row_valid[0]
                                   |-> phy_row_op[0] inside {LMC_ROW_MRW, LMC_ROW_REFAB});
  a_init_no_col: assert property (init_running |-> !phy_col_valid && !phy_row_valid[1]);
  a_train_quiet: assert property (phy_train_req |-> phy_row_valid == '0 && !phy_col_valid);

  // Initialization handshakes
  a_init_cmd_held: assert property (init_sched_cmd.valid && !sched_init_ready
                                    |=> init_sched_cmd.valid && $stable(init_sched_cmd));
  a_train_held: assert property (phy_train_req && !$past(phy_train_done) |=> phy_train_req);

  // Status inputs pass one boundary register, so responses come a cycle after the pins
  a_train_drop: assert property (phy_train_done |=> ##1 !phy_train_req);
  a_retrain_drop: assert property (phy_retrain_done |=> ##1 !phy_retrain_ack);
  a_status_registered: assert property ($past(rst_n) |-> phy_seq_rate_ack == $past(phy_rate_ack));
  a_done_sticky: assert property (init_all_done |=> init_all_done);
  a_host_open: assert property (init_host_open == init_all_done);

  // No command while the PHY retrains
  a_retrain_quiesced: assert property (phy_retrain_ack |-> init_sched_quiesce);
  a_retrain_quiet: assert property (phy_retrain_ack |-> phy_row_valid == '0 && !phy_col_valid);

  // The stack is handed over awake and never during a timing-set switch
  a_retrain_awake: assert property (phy_retrain_ack |-> !bank_pwr_powerdown && !bank_pwr_selfrefresh);
  a_retrain_no_switch: assert property (phy_retrain_ack |-> !seq_init_switch);

  // Count tXP after PDX and tXS after SRX apart from the bank engine
  logic       chan_pdx;
  logic       chan_srx;
  logic [9:0] exit_need;
  logic [9:0] exit_left_q;
  logic [9:0] exit_left_less;

  assign chan_pdx       = sched_all_cmd.row[0].valid && sched_all_cmd.row[0].op == LMC_ROW_PDX;
  assign chan_srx       = sched_all_cmd.row[0].valid && sched_all_cmd.row[0].op == LMC_ROW_SRX;
  assign exit_need      = chan_srx ? cfg.timing[cfg.timing_sel].t_xs : 10'(cfg.timing[cfg.timing_sel].t_xp);
  assign exit_left_less = (exit_left_q == '0) ? '0 : exit_left_q - 10'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_left_q <= '0;
    end else if ((chan_pdx || chan_srx) && exit_need != '0 && exit_need - 10'd1 > exit_left_less) begin
      exit_left_q <= exit_need - 10'd1;
    end else if (exit_left_q != '0) begin
      exit_left_q <= exit_left_less;
    end
  end

  a_retrain_exit: assert property (phy_retrain_ack |-> exit_left_q == '0)
    else $error("retrain acknowledged %0d cycles before tXP or tXS has passed", exit_left_q);

  // Read lanes pass unchanged once initialization has started
  for (genvar lane = 0; lane < LMC_LANES; lane++) begin : g_lane
    a_rd_valid: assert property (phy_slot_rd_beat[lane].valid == (phy_rd_valid[lane] && init_started_q));
    a_rd_data: assert property (phy_slot_rd_beat[lane].valid
                                |-> phy_slot_rd_beat[lane].data == phy_rd_data[lane]);
  end

  // Known outputs out of reset
  a_known: assert property (!$isunknown({phy_row_valid, phy_col_valid, phy_wr_valid, phy_train_req,
                                         phy_retrain_ack, init_all_done, init_sched_cmd.valid,
                                         init_sched_quiesce}));

endmodule

bind lmc_phy_if lmc_phy_if_checker u_checker (.*);

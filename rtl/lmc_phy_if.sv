// PHY boundary and initialization

module lmc_phy_if
  import lmc_pkg::*;
(
  input logic                                      clk,
  input logic                                      rst_n,
  input lmc_cfg_t                                  cfg,
  input logic                                      regs_init_start,
  output logic [3:0]                               init_regs_state,
  output logic                                     init_all_done,
  output logic                                     init_host_open,
  output lmc_row_cmd_t                             init_sched_cmd,
  input logic                                      sched_init_ready,
  output logic                                     init_sched_quiesce,
  input logic                                      sched_all_quiesced,
  input logic                                      pwr_init_debt_clear,
  output logic                                     init_pwr_training,
  input logic                                      bank_pwr_powerdown,
  input logic                                      bank_pwr_selfrefresh,
  input logic                                      pwr_all_active,
  input logic                                      bank_init_quiet,
  input logic                                      seq_init_switch,
  output logic                                     init_seq_training,
  input lmc_cmd_issue_t                            sched_all_cmd,
  input lmc_beat_t [LMC_LANES-1:0]                 slot_phy_wr_beat,
  output lmc_beat_t [LMC_LANES-1:0]                phy_slot_rd_beat,
  input logic                                      slot_phy_frame_start,
  output logic [1:0]                               phy_row_valid,
  output logic [1:0][3:0]                          phy_row_op,
  output logic [1:0]                               phy_row_all_layers,
  output logic [1:0][LMC_LAYER_W-1:0]              phy_row_layer,
  output logic [1:0][LMC_BANK_W-1:0]               phy_row_bank,
  output logic [1:0][LMC_ROW_W-1:0]                phy_row_addr,
  output logic [1:0][7:0]                          phy_row_mr_addr,
  output logic [1:0][7:0]                          phy_row_mr_data,
  output logic                                     phy_col_valid,
  output logic                                     phy_col_write,
  output logic                                     phy_col_auto_pre,
  output logic [LMC_LAYER_W-1:0]                   phy_col_layer,
  output logic                                     phy_col_layer_group,
  output logic [LMC_BANK_W-1:0]                    phy_col_bank,
  output logic [LMC_COL_W-1:0]                     phy_col_addr,
  output logic [LMC_LANES-1:0][LMC_BEAT_BITS-1:0]  phy_wr_data,
  output logic [LMC_LANES-1:0][LMC_BEAT_CHECK-1:0] phy_wr_check,
  output logic [LMC_LANES-1:0][LMC_BEAT_WORDS-1:0] phy_wr_mask,
  output logic [LMC_LANES-1:0]                     phy_wr_valid,
  input logic [LMC_LANES-1:0][LMC_BEAT_BITS-1:0]   phy_rd_data,
  input logic [LMC_LANES-1:0][LMC_BEAT_CHECK-1:0]  phy_rd_check,
  input logic [LMC_LANES-1:0]                      phy_rd_valid,
  output logic                                     phy_frame_start,
  input logic                                      phy_init_done,
  output logic                                     phy_train_req,
  input logic                                      phy_train_ack,
  input logic                                      phy_train_done,
  input logic                                      phy_retrain_req,
  output logic                                     phy_retrain_ack,
  input logic                                      phy_retrain_done,
  input logic                                      phy_rate_ack,
  output logic                                     phy_seq_rate_ack,
  input logic [1:0]                                phy_temp_rate,
  output logic [1:0]                               phy_pwr_temp_rate
);

  // Initialization and training steps, visible in the status register
  typedef enum logic [3:0] {
    INIT_IDLE        = 4'd0,
    INIT_WAIT_PHY    = 4'd1,
    INIT_MRW         = 4'd2,
    INIT_MRD_WAIT    = 4'd3,
    INIT_TRAIN_REQ   = 4'd4,
    INIT_TRAIN_WAIT  = 4'd5,
    INIT_REFRESH     = 4'd6,
    INIT_DONE        = 4'd7,
    INIT_RT_QUIESCE  = 4'd8,
    INIT_RT_ACTIVE   = 4'd9,
    INIT_RT_RELEASE  = 4'd10
  } lmc_init_state_e;

  // Cycles a quiesce request is held before the scheduler's answer counts
  localparam int unsigned QUIESCE_SETTLE = 3;
  localparam int unsigned MRW_INDEX_W    = $clog2(LMC_MR_ENTRIES);
  localparam logic [MRW_INDEX_W-1:0] MRW_LAST = MRW_INDEX_W'(LMC_MR_ENTRIES - 1);

  lmc_init_state_e                 init_state_q;
  lmc_init_state_e                 init_state_d;
  logic [MRW_INDEX_W-1:0]          mrw_index_q;
  logic                            mrw_index_en;
  logic [7:0]                      mrd_count_q;
  logic                            mrd_count_en;
  logic [7:0]                      mrd_count_d;
  logic [1:0]                      settle_count_q;
  logic                            settle_count_en;
  logic [1:0]                      settle_count_d;
  logic                            init_started_q;
  logic                            cmd_open_q;
  logic                            done_q;
  logic                            train_req_q;
  logic                            retrain_ack_q;
  logic                            quiesce_q;
  logic                            mrw_enable;
  logic                            mrw_last;
  logic                            training_q;
  logic                            retrain_go;
  logic                            quiet_q;
  logic                            stack_ready;

  // Register every PHY status input before any logic reads it
  typedef struct packed {
    logic       init_done;
    logic       train_ack;
    logic       train_done;
    logic       retrain_req;
    logic       retrain_done;
    logic       rate_ack;
    logic [1:0] temp_rate;
  } phy_status_t;

  phy_status_t status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q.init_done    <= phy_init_done;
      status_q.train_ack    <= phy_train_ack;
      status_q.train_done   <= phy_train_done;
      status_q.retrain_req  <= phy_retrain_req;
      status_q.retrain_done <= phy_retrain_done;
      status_q.rate_ack     <= phy_rate_ack;
      status_q.temp_rate    <= phy_temp_rate;
    end
  end

  assign phy_seq_rate_ack  = status_q.rate_ack;
  assign phy_pwr_temp_rate = status_q.temp_rate;

  // Mode-register table of the active set
  assign mrw_enable = cfg.mrw[cfg.timing_sel][mrw_index_q].enable;
  assign mrw_last   = (mrw_index_q == MRW_LAST);

  // Take a retrain request only once the sequencer has seen the training flag for a
  // cycle with no switch running. A commit seen in the same cycle as the request then
  // wins, and the request waits for its switch to end.
  assign retrain_go = status_q.retrain_req && training_q && !seq_init_switch;

  // Take the exit time from the bank engine's PDE readiness
  // That readiness looks two cycles ahead of the pins and also waits for tMRD and
  // for bursts and refreshes to end, so after one register the grant comes no
  // earlier than a PDE could.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= 1'b0;
    end else begin
      quiet_q <= bank_init_quiet;
    end
  end

  // Hand the stack over awake and quiet, with no power command pending
  assign stack_ready = !bank_pwr_powerdown && !bank_pwr_selfrefresh && pwr_all_active && quiet_q;

  // Initialization sequence
  always_comb begin
    init_state_d = init_state_q;
    unique case (init_state_q)
      INIT_IDLE: begin
        if (regs_init_start) begin
          init_state_d = INIT_WAIT_PHY;
        end
      end
      INIT_WAIT_PHY: begin
        if (status_q.init_done) begin
          init_state_d = INIT_MRW;
        end
      end
      INIT_MRW: begin
        if ((!mrw_enable || sched_init_ready) && mrw_last) begin
          init_state_d = INIT_MRD_WAIT;
        end
      end
      INIT_MRD_WAIT: begin
        if (mrd_count_q == '0) begin
          init_state_d = INIT_TRAIN_REQ;
        end
      end
      INIT_TRAIN_REQ: begin
        if (status_q.train_ack && status_q.train_done) begin
          init_state_d = INIT_REFRESH;
        end else if (status_q.train_ack) begin
          init_state_d = INIT_TRAIN_WAIT;
        end
      end
      INIT_TRAIN_WAIT: begin
        if (status_q.train_done) begin
          init_state_d = INIT_REFRESH;
        end
      end
      INIT_REFRESH: begin
        if (sched_init_ready) begin
          init_state_d = INIT_DONE;
        end
      end
      INIT_DONE: begin
        if (retrain_go) begin
          init_state_d = INIT_RT_QUIESCE;
        end
      end
      INIT_RT_QUIESCE: begin
        if (settle_count_q == QUIESCE_SETTLE[1:0] && sched_all_quiesced && pwr_init_debt_clear
            && stack_ready) begin
          init_state_d = INIT_RT_ACTIVE;
        end
      end
      INIT_RT_ACTIVE: begin
        if (status_q.retrain_done) begin
          init_state_d = INIT_RT_RELEASE;
        end
      end
      INIT_RT_RELEASE: begin
        if (!status_q.retrain_req) begin
          init_state_d = INIT_DONE;
        end
      end
      default: begin
        init_state_d = INIT_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_state_q <= INIT_IDLE;
    end else begin
      init_state_q <= init_state_d;
    end
  end

  // Walk the mode-register table, skipping disabled entries
  assign mrw_index_en = (init_state_q == INIT_MRW) && (!mrw_enable || sched_init_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrw_index_q <= '0;
    end else if (mrw_index_en) begin
      mrw_index_q <= mrw_index_q + 1'b1;
    end
  end

  // Hold training off for tMRD after the last mode-register write
  always_comb begin
    mrd_count_en = 1'b0;
    mrd_count_d  = mrd_count_q;
    if (init_state_q == INIT_MRW) begin
      mrd_count_en = 1'b1;
      mrd_count_d  = cfg.timing[cfg.timing_sel].t_mrd;
    end else if (init_state_q == INIT_MRD_WAIT && mrd_count_q != '0) begin
      mrd_count_en = 1'b1;
      mrd_count_d  = mrd_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrd_count_q <= '0;
    end else if (mrd_count_en) begin
      mrd_count_q <= mrd_count_d;
    end
  end

  // A quiesced flag raised for another requester can lag an activate that was
  // already picked, so the answer is only taken once the request has been seen
  // for QUIESCE_SETTLE cycles.
  always_comb begin
    settle_count_en = 1'b0;
    settle_count_d  = settle_count_q;
    if (init_state_q != INIT_RT_QUIESCE) begin
      settle_count_en = (settle_count_q != '0);
      settle_count_d  = '0;
    end else if (settle_count_q != QUIESCE_SETTLE[1:0]) begin
      settle_count_en = 1'b1;
      settle_count_d  = settle_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q <= '0;
    end else if (settle_count_en) begin
      settle_count_q <= settle_count_d;
    end
  end

  // Flag training to the sequencer from the request until the acknowledge falls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      training_q <= 1'b0;
    end else begin
      training_q <= ((init_state_q == INIT_DONE) && status_q.retrain_req)
                    || (init_state_d == INIT_RT_QUIESCE) || (init_state_d == INIT_RT_ACTIVE);
    end
  end

  assign init_seq_training = training_q;

  // Register the handshake and status outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_started_q <= 1'b0;
      cmd_open_q     <= 1'b0;
      done_q         <= 1'b0;
      train_req_q    <= 1'b0;
      retrain_ack_q  <= 1'b0;
      quiesce_q      <= 1'b0;
    end else begin
      if (init_state_q == INIT_IDLE && regs_init_start) begin
        init_started_q <= 1'b1;
      end
      if (init_state_q == INIT_WAIT_PHY && status_q.init_done) begin
        cmd_open_q <= 1'b1;
      end
      if (init_state_q == INIT_DONE) begin
        done_q <= 1'b1;
      end
      if (init_state_d == INIT_TRAIN_REQ) begin
        train_req_q <= 1'b1;
      end else if (train_req_q && status_q.train_done) begin
        train_req_q <= 1'b0;
      end
      if (init_state_d == INIT_RT_ACTIVE) begin
        retrain_ack_q <= 1'b1;
      end else if (retrain_ack_q) begin
        retrain_ack_q <= 1'b0;
      end
      if (init_state_d == INIT_RT_QUIESCE || init_state_d == INIT_RT_ACTIVE) begin
        quiesce_q <= 1'b1;
      end else if (quiesce_q) begin
        quiesce_q <= 1'b0;
      end
    end
  end

  // Report the step in the shared encoding of the register block
  always_comb begin
    unique case (init_state_q)
      INIT_IDLE:                        init_regs_state = LMC_INIT_WAIT_START;
      INIT_WAIT_PHY:                    init_regs_state = LMC_INIT_WAIT_PHY;
      INIT_MRW, INIT_MRD_WAIT:          init_regs_state = LMC_INIT_MODE_REGS;
      INIT_TRAIN_REQ, INIT_TRAIN_WAIT:  init_regs_state = LMC_INIT_TRAINING;
      INIT_REFRESH:                     init_regs_state = LMC_INIT_REFRESH;
      INIT_DONE:                        init_regs_state = LMC_INIT_DONE;
      INIT_RT_QUIESCE:                  init_regs_state = LMC_INIT_RETRAIN_PREP;
      default:                          init_regs_state = LMC_INIT_RETRAINING;
    endcase
  end

  assign init_all_done      = done_q;
  assign init_host_open     = done_q;
  assign phy_train_req      = train_req_q;
  assign phy_retrain_ack    = retrain_ack_q;

  // Stop refresh requests from the grant decision until training ends
  assign init_pwr_training  = (init_state_d == INIT_RT_ACTIVE);
  assign init_sched_quiesce = quiesce_q;

  // Register mode-register writes and the closing all-layer refresh
  logic [MRW_INDEX_W-1:0] mrw_index_d;
  lmc_mrw_t               mrw_entry_d;
  lmc_row_cmd_t           init_cmd_d;
  lmc_row_cmd_t           init_cmd_q;

  assign mrw_index_d = mrw_index_en ? mrw_index_q + 1'b1 : mrw_index_q;
  assign mrw_entry_d = cfg.mrw[cfg.timing_sel][mrw_index_d];

  always_comb begin
    init_cmd_d            = '0;
    init_cmd_d.all_layers = 1'b1;
    if (init_state_d == INIT_MRW && mrw_entry_d.enable) begin
      init_cmd_d.valid   = 1'b1;
      init_cmd_d.op      = LMC_ROW_MRW;
      init_cmd_d.mr_addr = mrw_entry_d.addr;
      init_cmd_d.mr_data = mrw_entry_d.data;
    end else if (init_state_d == INIT_REFRESH) begin
      init_cmd_d.valid = 1'b1;
      init_cmd_d.op    = LMC_ROW_REFAB;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_cmd_q <= '0;
    end else begin
      init_cmd_q <= init_cmd_d;
    end
  end

  assign init_sched_cmd = init_cmd_q;

  // Drive the command pins from the scheduler output register
  // No extra flop is placed here because the scheduler register is the
  // boundary register and the read-latency budget has no cycle to spare.
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      phy_row_valid[port]      = sched_all_cmd.row[port].valid & cmd_open_q;
      phy_row_op[port]         = sched_all_cmd.row[port].op;
      phy_row_all_layers[port] = sched_all_cmd.row[port].all_layers;
      phy_row_layer[port]      = sched_all_cmd.row[port].layer;
      phy_row_bank[port]       = sched_all_cmd.row[port].bank;
      phy_row_addr[port]       = sched_all_cmd.row[port].row;
      phy_row_mr_addr[port]    = sched_all_cmd.row[port].mr_addr;
      phy_row_mr_data[port]    = sched_all_cmd.row[port].mr_data;
    end
  end

  assign phy_col_valid       = sched_all_cmd.col.valid & cmd_open_q;
  assign phy_col_write       = sched_all_cmd.col.write;
  assign phy_col_auto_pre    = sched_all_cmd.col.auto_pre;
  assign phy_col_layer       = sched_all_cmd.col.layer;
  assign phy_col_layer_group = sched_all_cmd.col.layer_group;
  assign phy_col_bank        = sched_all_cmd.col.bank;
  assign phy_col_addr        = sched_all_cmd.col.col;

  // Drive the write lanes from the slot engine
  always_comb begin
    for (int lane = 0; lane < LMC_LANES; lane++) begin
      phy_wr_data[lane]  = slot_phy_wr_beat[lane].data;
      phy_wr_check[lane] = slot_phy_wr_beat[lane].check;
      phy_wr_mask[lane]  = slot_phy_wr_beat[lane].mask;
      phy_wr_valid[lane] = slot_phy_wr_beat[lane].valid & cmd_open_q;
    end
  end

  assign phy_frame_start = slot_phy_frame_start & init_started_q;

  // Fields that stay inside the controller
  logic unused_inputs;
  assign unused_inputs = ^{cfg, sched_all_cmd.col_src, sched_all_cmd.col_entry};

  // Pass the read lanes on
  // The slot engine decodes them at the pins and registers the decoded beats,
  // so that the last beat of a burst reaches the R register in its own cycle.
  for (genvar lane = 0; lane < LMC_LANES; lane++) begin : g_rd_lane
    assign phy_slot_rd_beat[lane].valid = phy_rd_valid[lane] & init_started_q;
    assign phy_slot_rd_beat[lane].mask  = '0;
    assign phy_slot_rd_beat[lane].check = phy_rd_check[lane];
    assign phy_slot_rd_beat[lane].data  = phy_rd_data[lane];
  end

endmodule

// Reconfiguration sequencer

module lmc_reconfig_seq
  import lmc_pkg::*;
(
  input logic                 clk,
  input logic                 rst_n,
  input lmc_cfg_t             cfg,
  input logic                 init_all_done,
  input lmc_commit_req_t      regs_seq_commit,
  output logic                seq_regs_commit_apply,
  output logic                seq_regs_busy,
  input lmc_spare_wr_t        regs_seq_spare_start,
  output logic                seq_regs_spare_done,
  input logic                 host_seq_idle,
  input logic                 map_seq_idle,
  input logic                 queue_seq_empty,
  input logic                 scrub_seq_idle,
  output logic                seq_host_hold,
  output logic                seq_sched_quiesce,
  output lmc_row_cmd_t        seq_sched_cmd,
  input logic                 sched_seq_ready,
  input lmc_cmd_issue_t       sched_all_cmd,
  input lmc_ref_req_t [LMC_LAYERS_MAX-1:0] ref_sched_req,
  input logic                 bank_pwr_powerdown,
  input logic                 bank_pwr_selfrefresh,
  input logic                 pwr_all_active,
  output logic                seq_pwr_block,
  input logic                 init_seq_training,
  output logic                seq_init_switch,
  output logic                phy_rate_req,
  output logic                phy_rate_half,
  input logic                 phy_seq_rate_ack,
  output lmc_int_req_t        seq_map_copy_req,
  output logic                seq_map_copy_valid,
  input logic                 map_seq_copy_ready,
  output lmc_copy_window_t    seq_map_copy_window,
  output lmc_spare_wr_t       seq_map_spare_wr,
  input logic                 map_seq_copy_restart,
  input logic [LMC_COL_W-1:0] map_seq_restart_col,
  input lmc_rd_cpl_t          slot_all_cpl,
  input lmc_rd_fwd_t          queue_all_fwd
);

  typedef enum logic [3:0] {
    SEQ_IDLE     = 4'd0,
    SEQ_HOLD     = 4'd1,
    SEQ_QUIESCE  = 4'd2,
    SEQ_SRE      = 4'd3,
    SEQ_SR_WAIT  = 4'd4,
    SEQ_RATE_REQ = 4'd5,
    SEQ_APPLY    = 4'd6,
    SEQ_SRX      = 4'd7,
    SEQ_MRW      = 4'd8,
    SEQ_END      = 4'd9
  } lmc_seq_state_e;

  // Cycles a quiesce request is held before power state and quiesced count
  localparam int unsigned QUIESCE_SETTLE = 3;

  localparam int unsigned MRW_INDEX_W = $clog2(LMC_MR_ENTRIES);
  localparam logic [MRW_INDEX_W-1:0] MRW_LAST = MRW_INDEX_W'(LMC_MR_ENTRIES - 1);

  lmc_seq_state_e             state_q;
  lmc_seq_state_e             state_d;
  logic                       commit_map_q;
  logic                       new_set_q;
  logic                       commit_latch;
  logic                       abort_q;
  logic                       abort_d;
  logic                       abort_set;
  logic [1:0]                 settle_q;
  logic [MRW_INDEX_W-1:0]     mrw_index_q;
  logic [MRW_INDEX_W-1:0]     mrw_index_d;
  logic                       mrw_index_en;
  logic                       mrw_go;
  logic [LMC_LAYERS_MAX-1:0]  exit_refresh_q;
  logic [LMC_LAYERS_MAX-1:0]  exit_refresh_d;
  logic [LMC_LAYERS_MAX-1:0]  refresh_forced;
  logic [LMC_LAYERS_MAX-1:0]  refresh_issued;
  logic                       exit_paid_q;
  logic                       exit_paid_d;
  logic                       exit_accept;
  logic                       hold_q;
  logic                       quiesce_q;
  logic                       stack_free;
  logic                       switch_go;
  logic                       switch_q;
  logic                       rate_req_q;
  logic                       rate_half_q;
  logic                       rate_start;
  logic                       rate_target;
  logic                       apply;
  logic                       idle_all;
  logic                       copy_seq_quiet;
  logic                       rate_change;
  logic                       active_half;
  logic                       mrw_enable;
  lmc_mrw_t                   mrw_entry_d;
  lmc_row_cmd_t               cmd_q;
  lmc_row_cmd_t               cmd_d;
  logic                       sre_issue;
  logic                       cmd_accept;
  logic                       apply_ready;

  // Copy engine
  lmc_seq_copy u_copy (
    .clk                  (clk),
    .rst_n                (rst_n),
    .regs_seq_spare_start (regs_seq_spare_start),
    .seq_regs_spare_done  (seq_regs_spare_done),
    .seq_copy_pause       (hold_q),
    .copy_seq_quiet       (copy_seq_quiet),
    .seq_map_copy_req     (seq_map_copy_req),
    .seq_map_copy_valid   (seq_map_copy_valid),
    .map_seq_copy_ready   (map_seq_copy_ready),
    .seq_map_copy_window  (seq_map_copy_window),
    .seq_map_spare_wr     (seq_map_spare_wr),
    .map_seq_copy_restart (map_seq_copy_restart),
    .map_seq_restart_col  (map_seq_restart_col),
    .slot_all_cpl         (slot_all_cpl),
    .queue_all_fwd        (queue_all_fwd)
  );

  // Safe point of an address-map commit
  // Each flag is a register of its unit, so together they are exact in the
  // cycle they are read. hold_q keeps the host port closed in that cycle.
  assign idle_all    = hold_q && host_seq_idle && map_seq_idle && queue_seq_empty && scrub_seq_idle
                       && copy_seq_quiet;
  assign active_half = cfg.timing[cfg.timing_sel].half_rate;
  assign rate_change = cfg.timing[new_set_q].half_rate != rate_half_q;
  assign mrw_enable  = cfg.mrw[new_set_q][mrw_index_q].enable;
  assign cmd_accept  = cmd_q.valid && sched_seq_ready;
  assign apply_ready = regs_seq_commit.valid && bank_pwr_selfrefresh && (!commit_map_q || idle_all);

  // Stack awake and left to the sequencer
  // The bank engine owns the power state, and the refresh and power unit
  // takes the stack out of power-down or its own self-refresh once it sees
  // the quiesce. Waiting for both keeps the sequencer from presenting an
  // exit that unit may already have issued, which would never be legal.
  assign sre_issue  = sched_all_cmd.row[0].valid && sched_all_cmd.row[0].op == LMC_ROW_SRE;
  assign stack_free = !bank_pwr_powerdown && !bank_pwr_selfrefresh && pwr_all_active;

  // Start a switch only after initialization and outside software self-refresh
  assign switch_go = init_all_done && !cfg.power.sr_request;

  // Commit sequence
  // A switch is taken up only outside training. The PHY interface starts training
  // only while no switch is flagged, so the two never overlap. A switch with a map
  // change is flagged from its hold, and enters the hold only once it could start.
  always_comb begin
    state_d      = state_q;
    apply        = 1'b0;
    commit_latch = 1'b0;
    abort_set    = 1'b0;
    rate_start   = 1'b0;
    rate_target  = rate_half_q;
    unique case (state_q)
      SEQ_IDLE: begin
        if (regs_seq_commit.valid) begin
          commit_latch = 1'b1;
          if (regs_seq_commit.map_change) begin
            state_d = (regs_seq_commit.switch_set && !(switch_go && !init_seq_training)) ? SEQ_IDLE : SEQ_HOLD;
          end else if (regs_seq_commit.switch_set) begin
            state_d = (switch_go && !init_seq_training) ? SEQ_QUIESCE : SEQ_IDLE;
          end else begin
            apply   = 1'b1;
            state_d = SEQ_END;
          end
        end
      end
      SEQ_HOLD: begin
        if (idle_all) begin
          if (regs_seq_commit.switch_set) begin
            state_d = switch_go ? SEQ_QUIESCE : SEQ_HOLD;
          end else begin
            apply   = regs_seq_commit.valid;
            state_d = SEQ_END;
          end
        end
      end
      SEQ_QUIESCE: begin
        // Present SRE once no refresh is forced, without waiting for idle banks.
        // Forced refreshes start under quiesce until SRE is pending, so at the
        // quarter refresh interval some bank is always inside its tRFC.
        if (settle_q == 2'(QUIESCE_SETTLE) && stack_free && refresh_forced == '0) begin
          state_d = SEQ_SRE;
        end
      end
      SEQ_SRE: begin
        if (cmd_accept) begin
          state_d = SEQ_SR_WAIT;
        end
      end
      SEQ_SR_WAIT: begin
        if (bank_pwr_selfrefresh || sre_issue) begin
          if (commit_map_q && !idle_all) begin
            abort_set = 1'b1;
            state_d   = SEQ_SRX;
          end else if (rate_change) begin
            rate_start  = !phy_seq_rate_ack;
            rate_target = cfg.timing[new_set_q].half_rate;
            state_d     = phy_seq_rate_ack ? SEQ_SR_WAIT : SEQ_RATE_REQ;
          end else if (apply_ready) begin
            apply   = 1'b1;
            state_d = SEQ_SRX;
          end else begin
            state_d = SEQ_APPLY;
          end
        end
      end
      SEQ_RATE_REQ: begin
        if (phy_seq_rate_ack) begin
          state_d = abort_q ? SEQ_SRX : SEQ_APPLY;
        end
      end
      SEQ_APPLY: begin
        if (!bank_pwr_selfrefresh) begin
          state_d = SEQ_QUIESCE;
        end else if (apply_ready) begin
          apply   = 1'b1;
          state_d = SEQ_SRX;
        end else if ((!regs_seq_commit.valid || (commit_map_q && !idle_all)) && !phy_seq_rate_ack) begin
          // Undo the rate change so the stack leaves self-refresh as it entered
          abort_set = 1'b1;
          if (rate_half_q != active_half) begin
            rate_start  = 1'b1;
            rate_target = active_half;
            state_d     = SEQ_RATE_REQ;
          end else begin
            state_d = SEQ_SRX;
          end
        end
      end
      SEQ_SRX: begin
        if (cmd_accept) begin
          state_d = SEQ_MRW;
        end
      end
      SEQ_MRW: begin
        if (mrw_go && (abort_q || (mrw_index_en && mrw_index_q == MRW_LAST))) begin
          state_d = SEQ_END;
        end
      end
      SEQ_END: begin
        state_d = SEQ_IDLE;
      end
      default: begin
        state_d = SEQ_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Latch what the pending commit changes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_map_q <= 1'b0;
      new_set_q    <= 1'b0;
    end else if (commit_latch) begin
      commit_map_q <= regs_seq_commit.map_change;
      new_set_q    <= regs_seq_commit.new_set;
    end
  end

  always_comb begin
    abort_d = abort_q;
    if (abort_set) begin
      abort_d = 1'b1;
    end else if (state_q == SEQ_END) begin
      abort_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else if (abort_set || state_q == SEQ_END) begin
      abort_q <= abort_d;
    end
  end

  // Count cycles since quiesce was requested
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (state_q != SEQ_QUIESCE) begin
      settle_q <= '0;
    end else if (settle_q != 2'(QUIESCE_SETTLE)) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // Walk the new set's mode-register table
  assign mrw_index_en = (state_q == SEQ_MRW) && mrw_go && !abort_q && (!mrw_enable || cmd_accept);

  // Refreshes owed at self-refresh exit
  // A layer whose refresh was forced at SRE must get that refresh before any
  // other command after tXS. The table walk, or the end of an abandoned
  // switch, waits for it with the quiesce still up, so neither an MRW nor
  // host traffic can overtake it.
  always_comb begin
    refresh_issued = '0;
    for (int port = 0; port < 2; port++) begin
      if (sched_all_cmd.row[port].valid
          && (sched_all_cmd.row[port].op == LMC_ROW_REFPB || sched_all_cmd.row[port].op == LMC_ROW_REFAB)) begin
        if (sched_all_cmd.row[port].all_layers) begin
          refresh_issued = '1;
        end else begin
          refresh_issued[sched_all_cmd.row[port].layer] = 1'b1;
        end
      end
    end
    for (int layer = 0; layer < LMC_LAYERS_MAX; layer++) begin
      refresh_forced[layer] = ref_sched_req[layer].valid && ref_sched_req[layer].forced;
    end
  end

  assign exit_accept = (state_q == SEQ_SRX) && cmd_accept;

  always_comb begin
    exit_refresh_d = exit_refresh_q & ~refresh_issued;
    if (exit_accept) begin
      exit_refresh_d = refresh_forced;
    end else if (state_q == SEQ_END) begin
      exit_refresh_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_refresh_q <= '0;
    end else if (exit_accept || state_q == SEQ_END
                 || (exit_refresh_q & refresh_issued) != '0) begin
      exit_refresh_q <= exit_refresh_d;
    end
  end

  // Debt paid down after self-refresh exit
  // The timers run again from SRX, and an MRW that is presented stops new
  // refreshes until it issues. The table walk therefore starts only after a
  // cycle in which no layer has a refresh forced, and keeps going once started
  // so that a presented MRW is never taken back.
  always_comb begin
    exit_paid_d = exit_paid_q;
    if (exit_accept || state_q == SEQ_END) begin
      exit_paid_d = 1'b0;
    end else if (state_q == SEQ_MRW && refresh_forced == '0) begin
      exit_paid_d = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_paid_q <= 1'b0;
    end else begin
      exit_paid_q <= exit_paid_d;
    end
  end

  assign mrw_go      = (exit_refresh_q == '0) && exit_paid_q;
  assign mrw_index_d = mrw_index_en ? mrw_index_q + 1'b1 : mrw_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrw_index_q <= '0;
    end else if (mrw_index_en) begin
      mrw_index_q <= mrw_index_d;
    end
  end

  // Hold, quiesce, power block and switch flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q    <= 1'b0;
      quiesce_q <= 1'b0;
      switch_q  <= 1'b0;
    end else begin
      if ((state_d == SEQ_HOLD && regs_seq_commit.switch_set) || state_d == SEQ_QUIESCE) begin
        switch_q <= 1'b1;
      end else if (state_d == SEQ_END || state_d == SEQ_IDLE) begin
        switch_q <= 1'b0;
      end
      if (state_d == SEQ_HOLD) begin
        hold_q <= 1'b1;
      end else if (state_d == SEQ_END || state_d == SEQ_IDLE) begin
        hold_q <= 1'b0;
      end
      if (state_d == SEQ_QUIESCE) begin
        quiesce_q <= 1'b1;
      end else if (state_d == SEQ_END || state_d == SEQ_IDLE) begin
        quiesce_q <= 1'b0;
      end
    end
  end

  // Rate-change handshake
  // The rate output follows the active set outside a switch, so the PHY can
  // take its starting rate from it, and moves only when a request rises.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_req_q  <= 1'b0;
      rate_half_q <= 1'b0;
    end else begin
      if (rate_start) begin
        rate_req_q <= 1'b1;
      end else if (phy_seq_rate_ack) begin
        rate_req_q <= 1'b0;
      end
      if (rate_start) begin
        rate_half_q <= rate_target;
      end else if (state_q == SEQ_IDLE) begin
        rate_half_q <= active_half;
      end
    end
  end

  // Self-refresh entry and exit and mode-register writes
  // The command is built from the next state and loaded into a register, because
  // the scheduler reads it in its pick stage. SRX waits for the rate acknowledge
  // to fall so the PHY has settled first.
  assign mrw_entry_d = cfg.mrw[new_set_q][mrw_index_d];

  always_comb begin
    cmd_d            = '0;
    cmd_d.all_layers = 1'b1;
    unique case (state_d)
      SEQ_SRE: begin
        cmd_d.valid = 1'b1;
        cmd_d.op    = LMC_ROW_SRE;
      end
      SEQ_SRX: begin
        cmd_d.valid = !phy_seq_rate_ack;
        cmd_d.op    = LMC_ROW_SRX;
      end
      SEQ_MRW: begin
        cmd_d.valid   = mrw_entry_d.enable && (exit_refresh_d == '0) && exit_paid_d && !abort_d;
        cmd_d.op      = LMC_ROW_MRW;
        cmd_d.mr_addr = mrw_entry_d.addr;
        cmd_d.mr_data = mrw_entry_d.data;
      end
      default: begin
        cmd_d.op = LMC_ROW_NOP;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= cmd_d;
    end
  end

  assign seq_sched_cmd = cmd_q;

  assign seq_regs_commit_apply = apply;
  assign seq_regs_busy         = (state_q != SEQ_IDLE);
  assign seq_host_hold         = hold_q;
  assign seq_sched_quiesce     = quiesce_q;
  assign seq_pwr_block         = quiesce_q;
  assign seq_init_switch       = switch_q;
  assign phy_rate_req          = rate_req_q;
  assign phy_rate_half         = rate_half_q;

  // Fields the sequencer does not look at
  logic unused_inputs;
  assign unused_inputs = ^{cfg, sched_all_cmd, ref_sched_req};

endmodule

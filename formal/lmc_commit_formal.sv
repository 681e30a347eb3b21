// Commit point proof harness

module lmc_commit_formal
  import lmc_pkg::*;
(
  input logic                 clk,
  input logic                 rst_n,
  input lmc_cfg_t             cfg,
  input logic                 init_all_done,
  input lmc_commit_req_t      regs_seq_commit,
  input lmc_spare_wr_t        regs_seq_spare_start,
  input logic                 host_seq_idle,
  input logic                 map_seq_idle,
  input logic                 queue_seq_empty,
  input logic                 scrub_seq_idle,
  input logic                 sched_seq_ready,
  input lmc_cmd_issue_t       sched_all_cmd,
  input lmc_ref_req_t [LMC_LAYERS_MAX-1:0] ref_sched_req,
  input logic                 bank_pwr_powerdown,
  input logic                 bank_pwr_selfrefresh,
  input logic                 pwr_all_active,
  input logic                 init_seq_training,
  input logic                 phy_seq_rate_ack,
  input logic                 map_seq_copy_ready,
  input logic                 map_seq_copy_restart,
  input logic [LMC_COL_W-1:0] map_seq_restart_col,
  input lmc_rd_cpl_t          slot_all_cpl,
  input lmc_rd_fwd_t          queue_all_fwd
);

  logic             seq_regs_commit_apply;
  logic             seq_regs_busy;
  logic             seq_regs_spare_done;
  logic             seq_host_hold;
  logic             seq_sched_quiesce;
  lmc_row_cmd_t     seq_sched_cmd;
  logic             seq_pwr_block;
  logic             seq_init_switch;
  logic             phy_rate_req;
  logic             phy_rate_half;
  lmc_int_req_t     seq_map_copy_req;
  logic             seq_map_copy_valid;
  lmc_copy_window_t seq_map_copy_window;
  lmc_spare_wr_t    seq_map_spare_wr;

  lmc_reconfig_seq dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cfg                   (cfg),
    .init_all_done         (init_all_done),
    .regs_seq_commit       (regs_seq_commit),
    .seq_regs_commit_apply (seq_regs_commit_apply),
    .seq_regs_busy         (seq_regs_busy),
    .regs_seq_spare_start  (regs_seq_spare_start),
    .seq_regs_spare_done   (seq_regs_spare_done),
    .host_seq_idle         (host_seq_idle),
    .map_seq_idle          (map_seq_idle),
    .queue_seq_empty       (queue_seq_empty),
    .scrub_seq_idle        (scrub_seq_idle),
    .seq_host_hold         (seq_host_hold),
    .seq_sched_quiesce     (seq_sched_quiesce),
    .seq_sched_cmd         (seq_sched_cmd),
    .sched_seq_ready       (sched_seq_ready),
    .sched_all_cmd         (sched_all_cmd),
    .ref_sched_req         (ref_sched_req),
    .bank_pwr_powerdown    (bank_pwr_powerdown),
    .bank_pwr_selfrefresh  (bank_pwr_selfrefresh),
    .pwr_all_active        (pwr_all_active),
    .seq_pwr_block         (seq_pwr_block),
    .init_seq_training     (init_seq_training),
    .seq_init_switch       (seq_init_switch),
    .phy_rate_req          (phy_rate_req),
    .phy_rate_half         (phy_rate_half),
    .phy_seq_rate_ack      (phy_seq_rate_ack),
    .seq_map_copy_req      (seq_map_copy_req),
    .seq_map_copy_valid    (seq_map_copy_valid),
    .map_seq_copy_ready    (map_seq_copy_ready),
    .seq_map_copy_window   (seq_map_copy_window),
    .seq_map_spare_wr      (seq_map_spare_wr),
    .map_seq_copy_restart  (map_seq_copy_restart),
    .map_seq_restart_col   (map_seq_restart_col),
    .slot_all_cpl          (slot_all_cpl),
    .queue_all_fwd         (queue_all_fwd)
  );

  // Previous-cycle copies of what the rules below look back at
  logic            first_q = 1'b1;
  logic            apply_q;
  logic            init_done_q;
  lmc_commit_req_t commit_q;
  logic [1:0]      half_rate_q;
  logic            switch_running_q;
  logic            sre_allowed_q;
  logic            training_q;
  logic            switch_q;

  always_ff @(posedge clk) begin
    first_q     <= 1'b0;
    apply_q     <= seq_regs_commit_apply;
    init_done_q <= init_all_done;
    commit_q    <= regs_seq_commit;
    half_rate_q <= {cfg.timing[1].half_rate, cfg.timing[0].half_rate};
    switch_running_q <= rst_n && (regs_seq_commit.valid ? regs_seq_commit.switch_set
                        : (switch_running_q && seq_regs_busy));
    training_q    <= init_seq_training;
    switch_q      <= seq_init_switch;
    sre_allowed_q <= (!bank_pwr_powerdown && !bank_pwr_selfrefresh && pwr_all_active)
                     || (seq_sched_cmd.valid && seq_sched_cmd.op == LMC_ROW_SRE);
  end

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == !first_q);
  end

  // Register block: a commit stays pending and unchanged until applied, and
  // is gone in the cycle after the apply. The rate of each set is locked while
  // a commit is pending or running, and initialization never goes back.
  always_ff @(posedge clk) begin
    if (!first_q) begin
      if (commit_q.valid && !apply_q) begin
        assume (regs_seq_commit == commit_q);
      end
      if (apply_q) begin
        assume (!regs_seq_commit.valid);
      end
      if (commit_q.valid || switch_running_q) begin
        assume ({cfg.timing[1].half_rate, cfg.timing[0].half_rate} == half_rate_q);
      end
      if (init_done_q) begin
        assume (init_all_done);
      end
    end
  end

  // Commit point
  always_ff @(posedge clk) begin
    if (!first_q) begin
      // Applied only while a commit is pending, one cycle at a time
      assert (!seq_regs_commit_apply || regs_seq_commit.valid);
      assert (!(apply_q && seq_regs_commit_apply));

      // Address map: host held and every stage empty in the apply cycle
      assert (!(seq_regs_commit_apply && regs_seq_commit.map_change)
              || (seq_host_hold && host_seq_idle && map_seq_idle && queue_seq_empty && scrub_seq_idle
                  && !seq_map_copy_valid));

      // Timing set: after initialization, inside self-refresh, quiesced and
      // blocked, with the PHY at the new rate
      assert (!(seq_regs_commit_apply && regs_seq_commit.switch_set)
              || (init_all_done && bank_pwr_selfrefresh && seq_sched_quiesce && seq_pwr_block
                  && !phy_rate_req && phy_rate_half == cfg.timing[regs_seq_commit.new_set].half_rate));

      // Anything else is applied in the first cycle it is seen by an idle sequencer
      assert (!(regs_seq_commit.valid && !seq_regs_busy && !regs_seq_commit.map_change
                && !regs_seq_commit.switch_set)
              || seq_regs_commit_apply);

      // Rate changes and maintenance commands only inside a quiesced switch
      assert (!phy_rate_req || (seq_sched_quiesce && seq_pwr_block));
      assert (!seq_sched_cmd.valid || (seq_sched_quiesce && seq_pwr_block));

      // Power commands: never PDX, and SRE first presented only after a cycle
      // with the stack awake and the power unit active
      assert (!seq_sched_cmd.valid || seq_sched_cmd.op inside {LMC_ROW_SRE, LMC_ROW_SRX, LMC_ROW_MRW});
      assert (!(seq_sched_cmd.valid && seq_sched_cmd.op == LMC_ROW_SRE) || sre_allowed_q);
      assert (!seq_host_hold || seq_regs_busy);

      // A switch is taken up only after a cycle without training, and stays flagged to its end
      assert (!(seq_init_switch && !switch_q && training_q));
      assert (!seq_sched_quiesce || seq_init_switch);

      // Each kind of commit point is reachable
      cover (seq_regs_commit_apply && regs_seq_commit.switch_set && phy_rate_half != half_rate_q[0]);
      cover (seq_regs_commit_apply && regs_seq_commit.switch_set && regs_seq_commit.map_change);
      cover (seq_regs_commit_apply && regs_seq_commit.map_change && !regs_seq_commit.switch_set);
      cover (regs_seq_commit.valid && regs_seq_commit.switch_set && init_all_done && !seq_regs_busy
             && training_q && !cfg.power.sr_request);
    end
  end

endmodule

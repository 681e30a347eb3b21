// Shadow commit proof harness

module lmc_commit_config_formal
  import lmc_pkg::*;
  import lmc_regs_pkg::*;
(
  input logic              clk,
  input logic              rst_n,
  input lmc_regs_cfg_sel_t regs_config_sel,
  input logic              regs_config_write,
  input logic [31:0]       regs_config_wdata,
  input logic              regs_config_init_start,
  input logic              regs_config_commit_go,
  input logic              seq_regs_commit_apply,
  input logic              seq_regs_busy
);

  lmc_cfg_t        cfg;
  lmc_commit_req_t regs_seq_commit;
  logic [31:0]     config_regs_rdata;
  logic            config_regs_init_started;
  logic            config_regs_pending;
  logic            config_regs_switch_busy;
  logic [1:0]      config_regs_set_locked;
  logic            config_regs_commit_done;

  lmc_regs_config dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_config_sel          (regs_config_sel),
    .regs_config_write        (regs_config_write),
    .regs_config_wdata        (regs_config_wdata),
    .regs_config_init_start   (regs_config_init_start),
    .regs_config_commit_go    (regs_config_commit_go),
    .seq_regs_commit_apply    (seq_regs_commit_apply),
    .seq_regs_busy            (seq_regs_busy),
    .regs_all_cfg             (cfg),
    .regs_seq_commit          (regs_seq_commit),
    .config_regs_rdata        (config_regs_rdata),
    .config_regs_init_started (config_regs_init_started),
    .config_regs_pending      (config_regs_pending),
    .config_regs_switch_busy  (config_regs_switch_busy),
    .config_regs_set_locked   (config_regs_set_locked),
    .config_regs_commit_done  (config_regs_commit_done)
  );

  // Policy group as the units see it, without the live self-refresh request
  typedef struct packed {
    lmc_sched_cfg_t sched;
    logic           refresh_enable;
    logic           all_bank;
    logic           pd_enable;
    logic [9:0]     pd_idle;
    logic           sr_enable;
    logic [15:0]    sr_idle;
    lmc_scrub_cfg_t scrub;
  } policy_view_t;

  policy_view_t policy;
  policy_view_t shadow_policy;

  assign policy = '{
    sched: cfg.sched,
    refresh_enable: cfg.power.refresh_enable,
    all_bank: cfg.power.all_bank,
    pd_enable: cfg.power.pd_enable,
    pd_idle: cfg.power.pd_idle,
    sr_enable: cfg.power.sr_enable,
    sr_idle: cfg.power.sr_idle,
    scrub: cfg.scrub
  };

  // Read the shadows and change flags inside the block, because no port shows
  // them. These and the timing-set change flags are the only internal signals
  // used.
  assign shadow_policy = '{
    sched: dut.shadow_policy_q.sched,
    refresh_enable: dut.shadow_policy_q.refresh_enable,
    all_bank: dut.shadow_policy_q.all_bank,
    pd_enable: dut.shadow_policy_q.pd_enable,
    pd_idle: dut.shadow_policy_q.pd_idle,
    sr_enable: dut.shadow_policy_q.sr_enable,
    sr_idle: dut.shadow_policy_q.sr_idle,
    scrub: dut.shadow_policy_q.scrub
  };

  // Previous-cycle copies
  logic              first_q = 1'b1;
  logic              apply_q;
  logic              init_start_q;
  logic              commit_go_q;
  logic              map_changed_q;
  logic              policy_changed_q;
  logic              select_changed_q;
  lmc_commit_req_t   commit_q;
  lmc_map_cfg_t      map_q;
  policy_view_t      policy_q;
  logic              timing_sel_q;
  lmc_timing_t [1:0] timing_q;
  logic              switch_running_q;

  always_ff @(posedge clk) begin
    first_q          <= 1'b0;
    apply_q          <= seq_regs_commit_apply;
    init_start_q     <= regs_config_init_start;
    commit_go_q      <= regs_config_commit_go;
    map_changed_q    <= dut.map_changed_q;
    policy_changed_q <= dut.policy_changed_q;
    select_changed_q <= dut.timing_sel_changed_q;
    commit_q         <= regs_seq_commit;
    map_q            <= cfg.map;
    policy_q         <= policy;
    timing_sel_q     <= cfg.timing_sel;
    timing_q         <= cfg.timing;
    switch_running_q <= rst_n && (regs_seq_commit.valid ? regs_seq_commit.switch_set
                        : (switch_running_q && seq_regs_busy));
  end

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == !first_q);
  end

  // Register access rules
  //
  // The register block decodes one register per write and refuses a shadow
  // write or COMMIT while a commit is pending, a write to a locked timing set,
  // BOOT after INIT.START, COMMIT.GO before it and INIT.START twice.
  logic shadow_write;
  logic set_write_0;
  logic set_write_1;

  assign shadow_write = regs_config_write
                      && ((regs_config_sel.map != '0) || (regs_config_sel.policy != '0)
                          || regs_config_sel.timing_sel || (regs_config_sel.ts != '0)
                          || (regs_config_sel.mr != '0));
  assign set_write_0  = regs_config_write && ((regs_config_sel.ts[0] != '0) || (regs_config_sel.mr[0] != '0));
  assign set_write_1  = regs_config_write && ((regs_config_sel.ts[1] != '0) || (regs_config_sel.mr[1] != '0));

  always_comb begin
    assume ((regs_config_sel & (regs_config_sel - 1'b1)) == '0);
    assume (!(regs_config_init_start && regs_config_commit_go));
    assume (!((regs_config_init_start || regs_config_commit_go) && (regs_config_sel != '0)));
    assume (!(shadow_write && config_regs_pending));
    assume (!(regs_config_commit_go && config_regs_pending));
    assume (!(regs_config_commit_go && !config_regs_init_started));
    assume (!(regs_config_init_start && config_regs_init_started));
    assume (!(regs_config_write && regs_config_sel.boot && config_regs_init_started));
    assume (!(set_write_0 && config_regs_set_locked[0]));
    assume (!(set_write_1 && config_regs_set_locked[1]));
  end

  // Sequencer rules, proved on the sequencer by the commit-point harness
  always_comb begin
    assume (!seq_regs_commit_apply || regs_seq_commit.valid);
    if (!first_q) begin
      assume (!(apply_q && seq_regs_commit_apply));
    end
  end

  // Commit of the shadow groups
  always_ff @(posedge clk) begin
    if (rst_n && !first_q) begin
      // A pending commit is held unchanged until applied and is gone after it
      assert (!(commit_q.valid && !apply_q) || (regs_seq_commit == commit_q));
      assert (!apply_q || !regs_seq_commit.valid);

      // The map, policy and select groups change only at the edge after an
      // apply or INIT.START
      assert ((cfg.map == map_q) || apply_q || init_start_q);
      assert ((policy == policy_q) || apply_q || init_start_q);
      assert ((cfg.timing_sel == timing_sel_q) || apply_q || init_start_q);

      // At that edge every changed group takes its shadow and the others stay
      if (apply_q) begin
        assert (map_changed_q ? (cfg.map == dut.shadow_map_q) : (cfg.map == map_q));
        assert (policy_changed_q ? (policy == shadow_policy) : (policy == policy_q));
        assert (select_changed_q ? (cfg.timing_sel == dut.shadow_timing_sel_q)
                                 : (cfg.timing_sel == timing_sel_q));
      end

      // After INIT.START the select moves only through a switch commit
      assert ((cfg.timing_sel == timing_sel_q) || init_start_q || (apply_q && commit_q.switch_set));

      // A timing set changes at COMMIT.GO only while inactive, and never
      // while a commit is pending or a switch runs
      for (int set = 0; set < 2; set++) begin
        assert ((cfg.timing[set] == timing_q[set]) || init_start_q
                || (commit_go_q && (timing_sel_q != set[0])));
      end
      assert (!(commit_q.valid || switch_running_q) || (cfg.timing == timing_q));

      // Strengthening for induction
      assert (!regs_seq_commit.valid || config_regs_init_started);
      assert (!config_regs_switch_busy || config_regs_init_started);
      assert (!switch_running_q || config_regs_switch_busy || regs_seq_commit.valid);
      assert (!regs_seq_commit.valid || (regs_seq_commit.switch_set == config_regs_switch_busy));
      assert (!(regs_seq_commit.valid || config_regs_switch_busy) || (dut.set_changed_q == '0));
      if (regs_seq_commit.valid) begin
        assert (regs_seq_commit.map_change == dut.map_changed_q);
        assert (regs_seq_commit.switch_set == (dut.timing_sel_changed_q
                                               && (dut.shadow_timing_sel_q != cfg.timing_sel)));
        assert (regs_seq_commit.new_set == dut.shadow_timing_sel_q);
      end
      for (int set = 0; set < 2; set++) begin
        assert (!(dut.set_changed_q[set] && config_regs_init_started && (cfg.timing_sel == set[0])));
      end

      // A commit of two groups at once is reachable
      cover (apply_q && (cfg.map != map_q) && (policy != policy_q));
      cover (apply_q && (cfg.timing_sel != timing_sel_q) && (cfg.map != map_q));
    end
  end

endmodule

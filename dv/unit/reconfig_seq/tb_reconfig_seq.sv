// Reconfiguration sequencer unit testbench

module tb_reconfig_seq;
  import lmc_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 600000;
  localparam int unsigned SWITCH_BUDGET   = 300;
  localparam int unsigned QUEUE_CAP       = 12;
  localparam int unsigned COLUMNS         = 64;

  // Forced refreshes at the quarter interval of the default set, in cycles
  localparam int unsigned STORM_INTERVAL  = 20;
  localparam int unsigned STORM_RFC       = 44;

  // Request kinds inside the pipeline model
  localparam int KIND_HOST    = 0;
  localparam int KIND_SCRUB   = 1;
  localparam int KIND_COPY_RD = 2;
  localparam int KIND_COPY_WR = 3;

  typedef struct {
    int                       kind;
    int                       version;
    int                       tag;
    int                       col;
    logic [LMC_LINE_BITS-1:0] data;
    bit                       issued;
    bit                       forward;
    longint                   due;
  } item_t;

  typedef struct {
    bit                       valid;
    logic [LMC_LINE_BITS-1:0] data;
    logic [LMC_WORDS-1:0]     poison;
  } copy_expect_t;

  // Clock, reset and cycle count
  logic   clk;
  logic   rst_n;
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Device ports
  lmc_cfg_t             cfg;
  logic                 init_all_done;
  lmc_commit_req_t      regs_seq_commit;
  logic                 seq_regs_commit_apply;
  logic                 seq_regs_busy;
  lmc_spare_wr_t        regs_seq_spare_start;
  logic                 seq_regs_spare_done;
  logic                 host_seq_idle;
  logic                 map_seq_idle;
  logic                 queue_seq_empty;
  logic                 scrub_seq_idle;
  logic                 seq_host_hold;
  logic                 seq_sched_quiesce;
  logic                 sched_drained;
  lmc_row_cmd_t         seq_sched_cmd;
  logic                 sched_seq_ready;
  lmc_cmd_issue_t       sched_all_cmd;
  lmc_ref_req_t [LMC_LAYERS_MAX-1:0] ref_sched_req;
  logic                 bank_pwr_powerdown;
  logic                 bank_pwr_selfrefresh;
  logic                 pwr_all_active;
  logic                 seq_pwr_block;
  logic                 init_seq_training;
  logic                 seq_init_switch;
  logic                 phy_rate_req;
  logic                 phy_rate_half;
  logic                 phy_rate_ack;
  logic                 phy_seq_rate_ack;
  lmc_int_req_t         seq_map_copy_req;
  logic                 seq_map_copy_valid;
  logic                 map_seq_copy_ready;
  lmc_copy_window_t     seq_map_copy_window;
  lmc_spare_wr_t        seq_map_spare_wr;
  logic                 map_seq_copy_restart;
  logic [LMC_COL_W-1:0] map_seq_restart_col;
  lmc_rd_cpl_t          slot_all_cpl;
  lmc_rd_fwd_t          queue_all_fwd;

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

  // Test knobs, set by the test sequence
  int  knob_host_rate;       // percent chance of a new host access per cycle
  int  knob_scrub_rate;      // per mille chance of a scrub request per cycle
  int  knob_power_rate;      // per mille chance the power model enters a state
  int  knob_drain_max;       // cycles the scheduler takes to quiesce, at most
  int  knob_rate_delay_max;  // cycles the PHY takes to change rate, at most
  int  knob_ready_stall;     // percent of cycles the scheduler refuses a command
  int  knob_copy_stall;      // percent of cycles the pipeline refuses a copy
  int  knob_fwd_rate;        // percent of copy reads answered by forwarding
  int  knob_err_rate;        // percent of copy reads returned with an error
  int  knob_restart_delay;   // 0 or 1 cycles from a host write to its restart
  bit  knob_copy_row;        // host writes aim at the row being copied
  bit  knob_storm;           // forced refreshes overlap under quiesce
  bit  knob_exit_reforce;    // refreshes are forced again after SRX, as the debt climbs through tXS
  bit  knob_power_hold;      // the power model leaves a state only for the block, as software holds it
  bit  force_entry;          // the power model presents force_op once, as soon as the stack is awake
  bit  power_entered;        // the forced entry was taken
  bit  power_exit_now;       // the power model leaves its state at once, as when CTRL.SR_REQ clears
  lmc_row_op_e force_op;
  bit  scrub_force;          // one scrub request now, whatever the rate

  int  checks = 0;
  int  errors_seen = 0;

  task automatic fail(input string message);
    $display("state %0d, hold %0d, quiesce %0d, idle %0d%0d%0d, copy quiet %0d, stack sr %0d pd %0d, rate req %0d ack %0d, commit %0d",
             dut.state_q, seq_host_hold, seq_sched_quiesce, host_seq_idle, map_seq_idle, queue_seq_empty,
             dut.copy_seq_quiet, stack_sr, stack_pd, phy_rate_req, phy_rate_ack, regs_seq_commit.valid);
    $display("TEST FAILED: %s (cycle %0d)", message, cycle);
    $fatal(1, message);
  endtask

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      $display("TEST FAILED: %s (cycle %0d)", message, cycle);
      $fatal(1, message);
    end
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic bit chance_mille(input int mille);
    return $urandom_range(999) < mille;
  endfunction

  function automatic logic [LMC_LINE_BITS-1:0] random_line();
    logic [LMC_LINE_BITS-1:0] line;
    for (int i = 0; i < LMC_LINE_BITS / 32; i++) line[i*32+:32] = $urandom();
    return line;
  endfunction

  // Register block model: active configuration and the pending commit
  int  map_version;          // address map generation, bumped by every map commit
  int  shadow_map_version;
  bit  shadow_sel;
  int  commits_applied = 0;
  bit  pending_seen;
  bit  pending_busy;
  longint pending_since;

  lmc_cfg_t        cfg_q;
  lmc_commit_req_t commit_request;
  bit              commit_raise;
  lmc_spare_wr_t   spare_start_request;
  bit              spare_start_raise;

  assign cfg = cfg_q;

  function automatic lmc_cfg_t default_cfg();
    lmc_cfg_t value;
    value = '0;
    value.timing[0].half_rate = 1'b0;
    value.timing[1].half_rate = 1'b1;
    for (int set = 0; set < 2; set++) begin
      value.timing[set].t_ckesr = 10'd5;
      value.timing[set].t_xs    = 10'd90;
      value.timing[set].t_mrd   = 8'd3;
      value.timing[set].t_cke   = 8'd3;
    end
    return value;
  endfunction

  // Give every set a fresh random mode-register table
  function automatic void randomize_tables();
    for (int set = 0; set < 2; set++) begin
      for (int entry = 0; entry < LMC_MR_ENTRIES; entry++) begin
        cfg_q.mrw[set][entry].enable = chance(60);
        cfg_q.mrw[set][entry].addr   = 8'($urandom());
        cfg_q.mrw[set][entry].data   = 8'($urandom());
      end
    end
  endfunction

  // Scheduler and stack model: channel commands, self-refresh, power-down
  lmc_row_cmd_t issue_q;            // command accepted last cycle, issued this cycle
  bit           issue_from_seq_q;
  bit           stack_sr;
  bit           stack_pd;
  longint       last_sre;
  longint       last_srx;
  longint       last_mrw;
  longint       last_pde;
  int           drain_count;
  bit           quiesce_seen;
  bit           stall_q;
  lmc_row_cmd_t power_cmd_q;        // the power model's presented command
  bit           block_seen_q;       // the power model sees the block one cycle late
  bit           power_owned_sr;
  bit           power_exit_q;       // the power model's PDX or SRX is in the issue register
  bit           power_issue_q;      // any command of the power model is in the issue register
  int           power_exits = 0;
  bit           sched_issue_active; // bursts may issue (queue drains)

  // Forced refresh storm on the last layer: a refresh is forced every interval and
  // the scheduler issues it unless a maintenance command is pending, each keeping
  // a bank busy for tRFC
  localparam int unsigned STORM_LAYER = LMC_LAYERS_MAX - 1;
  bit  storm_due;
  bit  storm_issue_q;
  int  storm_left;
  int  storm_gap;
  int  storm_starts = 0;
  int  storm_overlap = 0;

  // Refresh model: layers forced at SRE keep their request through self-refresh
  logic [LMC_LAYERS_MAX-1:0] forced_q;
  logic [LMC_LAYERS_MAX-1:0] exit_owed;
  int                        exit_refreshes = 0;
  bit                        refresh_take;
  int unsigned               refresh_layer;

  always_comb begin
    for (int layer = 0; layer < LMC_LAYERS_MAX; layer++) begin
      ref_sched_req[layer]        = '0;
      ref_sched_req[layer].valid  = forced_q[layer] || (layer == STORM_LAYER && storm_due);
      ref_sched_req[layer].forced = ref_sched_req[layer].valid;
    end
    refresh_layer = 0;
    for (int layer = LMC_LAYERS_MAX - 1; layer >= 0; layer--) begin
      if (forced_q[layer]) refresh_layer = layer;
    end
  end

  function automatic logic [LMC_LAYERS_MAX-1:0] forced_layers();
    logic [LMC_LAYERS_MAX-1:0] layers;
    for (int layer = 0; layer < LMC_LAYERS_MAX; layer++) begin
      layers[layer] = ref_sched_req[layer].valid && ref_sched_req[layer].forced;
    end
    return layers;
  endfunction

  function automatic bit command_legal(input lmc_row_cmd_t command, input longint now);
    lmc_timing_t timing;
    timing = cfg_q.timing[cfg_q.timing_sel];
    unique case (command.op)
      LMC_ROW_SRE: return !stack_sr && !stack_pd && !issue_q.valid
                          && storm_left == 0
                          && (sched_drained || (command == power_cmd_q && queue_size_q == 0));
      LMC_ROW_SRX: return stack_sr && (now + 1 - last_sre) >= longint'(timing.t_ckesr);
      LMC_ROW_PDE: return !stack_sr && !stack_pd && !issue_q.valid;
      LMC_ROW_PDX: return stack_pd && (now + 1 - last_pde) >= longint'(timing.t_cke);
      LMC_ROW_MRW: return !stack_sr && !stack_pd && (now + 1 - last_srx) >= longint'(timing.t_xs)
                          && (now + 1 - last_mrw) >= longint'(timing.t_mrd);
      default: return 1'b0;
    endcase
  endfunction

  logic seq_take;
  logic power_take;

  always_comb begin
    seq_take   = seq_sched_cmd.valid && !stall_q && command_legal(seq_sched_cmd, cycle);
    power_take = !seq_take && power_cmd_q.valid && command_legal(power_cmd_q, cycle);
  end

  assign sched_seq_ready      = seq_take;
  assign bank_pwr_selfrefresh = stack_sr;
  assign bank_pwr_powerdown   = stack_pd;

  // The power model is active when it presents nothing, has nothing in the
  // issue register and holds no power state of its own
  assign pwr_all_active = !power_cmd_q.valid && !power_issue_q && !stack_pd && !(stack_sr && power_owned_sr);

  always_comb begin
    sched_all_cmd        = '0;
    sched_all_cmd.row[0] = issue_q;
  end

  // PHY interface model of retraining. As in the PHY interface, the training flag
  // rises in the cycle after the request is seen, and training takes the stack only
  // once the flag has been up for a cycle with no switch running.
  int     knob_train_rate;    // per mille chance of a retrain request per cycle
  int     knob_train_max;     // cycles a training lasts, at most
  bit     train_request;
  bit     train_flag_q;
  bit     train_active;
  bit     train_deferred;
  int     train_left;
  int     trainings_done = 0;
  int     trainings_deferred = 0;
  int     switches_deferred = 0;

  assign init_seq_training = train_flag_q;

  task automatic step_training();
    if (train_active) begin
      check(!seq_sched_quiesce && !seq_sched_cmd.valid && !phy_rate_req,
            "training overlaps a timing-set switch");
      if (regs_seq_commit.valid && regs_seq_commit.switch_set) begin
        switches_deferred += (train_left == 0);
      end
      if (train_left == 0) begin
        train_active  = 1'b0;
        train_request = 1'b0;
        trainings_done++;
      end else begin
        train_left--;
      end
    end else if (train_request && train_flag_q) begin
      if (!seq_init_switch) begin
        train_active       = 1'b1;
        train_left         = 1 + $urandom_range(knob_train_max);
        trainings_deferred += train_deferred;
        train_deferred     = 1'b0;
      end else begin
        train_deferred = 1'b1;
      end
    end else if (!train_request && chance_mille(knob_train_rate)) begin
      train_request = 1'b1;
    end
    train_flag_q <= train_request;
  endtask

  // Host, request pipeline and queue model
  int     host_pending_q;
  bit     hold_seen_q;
  bit     scrub_pending_q;
  int     scrub_line_q;
  bit     stage_valid_q;
  item_t  stage_item;
  item_t  queue_items[$];
  int     queue_size_q;
  bit     copy_stall_q;
  int     host_col_q;
  logic [LMC_LINE_BITS-1:0] host_data_q;

  logic stage_free;
  logic copy_take;
  logic host_take;
  logic scrub_take;
  logic restart_now;
  logic restart_q;
  logic [LMC_COL_W-1:0] restart_col_q;
  logic host_hits_copy;
  int   window_distance;

  always_comb begin
    stage_free = !stage_valid_q || queue_size_q < int'(QUEUE_CAP);
    copy_take  = seq_map_copy_valid && stage_free && !copy_stall_q;
    host_take  = !copy_take && host_pending_q > 0 && stage_free;
    scrub_take = !copy_take && !host_take && scrub_pending_q && stage_free;
  end

  assign map_seq_copy_ready = stage_free && !copy_stall_q;
  assign map_seq_idle       = !stage_valid_q && !host_take && !scrub_take && !copy_take;
  assign host_seq_idle      = host_pending_q == 0;
  assign queue_seq_empty    = queue_size_q == 0;
  assign scrub_seq_idle     = !scrub_pending_q && scrub_line_q == 0;

  // Restart request of a host write to a column at or past the copy head
  always_comb begin
    window_distance = host_col_q - int'(seq_map_copy_window.next_col);
    host_hits_copy  = host_take && knob_copy_row && seq_map_copy_window.active;
    restart_now     = host_hits_copy && window_distance >= 0 && window_distance < int'(LMC_COPY_SLOTS);
  end

  assign map_seq_copy_restart = knob_restart_delay == 0 ? restart_now : restart_q;
  assign map_seq_restart_col  = knob_restart_delay == 0 ? LMC_COL_W'(host_col_q) : restart_col_q;

  // Memory model of the row being copied and of its spare row
  logic [LMC_LINE_BITS-1:0] mem_source[COLUMNS];
  logic [LMC_LINE_BITS-1:0] mem_spare[COLUMNS];
  logic [LMC_WORDS-1:0]     mem_spare_poison[COLUMNS];
  copy_expect_t             copy_expect[COLUMNS];
  bit                       read_open[COLUMNS];
  bit                       tag_busy[LMC_COPY_SLOTS];
  bit                       spare_valid;
  lmc_spare_wr_t            spare_request;
  int                       copies_done = 0;
  int                       copy_restarts = 0;
  int                       copy_writes = 0;
  int                       copy_reads = 0;
  bit                       swap_seen_q;

  // PHY rate model
  bit     phy_rate;
  int     rate_count;
  longint rate_req_rise;
  longint rate_time;

  // Completions driven into the copy engine
  lmc_rd_cpl_t cpl_q;
  lmc_rd_fwd_t fwd_q;

  assign slot_all_cpl  = cpl_q;
  assign queue_all_fwd = fwd_q;

  // Switch monitor
  bit     mon_switch;
  bit     mon_applied;
  bit     mon_srx_after_apply;
  longint mon_valid_time;
  longint mon_quiesced_time;
  longint mon_quiesce_time;
  longint mon_total;
  longint mon_drain;
  longint mon_rate;
  int     mon_mrw_count;
  longint mon_srx_time;
  int     switches_done = 0;
  int     switch_aborts = 0;
  int     worst_overhead = 0;
  bit     mon_map;
  lmc_mrw_t mon_expected_mrw[$];

  // Exit monitor: the MRW waits for a cycle after SRX with no refresh forced
  bit           mon_srx_taken;
  bit           mon_paid_seen;
  bit           mon_mrw_presented;
  lmc_row_cmd_t mon_prev_cmd;
  bit           mon_prev_take;
  int           exit_forced_cycles = 0;
  int           exit_reforced_after_mrw = 0;

  // One environment step per clock edge
  task automatic env_reset();
    cfg_q               = default_cfg();
    randomize_tables();
    regs_seq_commit     <= '0;
    regs_seq_spare_start <= '0;
    map_version         = 0;
    shadow_map_version  = 0;
    shadow_sel          = 1'b0;
    issue_q             <= '0;
    forced_q            <= '0;
    exit_owed           = '0;
    issue_from_seq_q    <= 1'b0;
    stack_sr            <= 1'b0;
    stack_pd            <= 1'b0;
    last_sre            = -1000;
    last_srx            = -1000;
    last_mrw            = -1000;
    last_pde            = -1000;
    drain_count         = 0;
    quiesce_seen        = 1'b0;
    stall_q             <= 1'b0;
    power_cmd_q         <= '0;
    block_seen_q        <= 1'b0;
    power_owned_sr      = 1'b0;
    power_exit_q        <= 1'b0;
    power_issue_q       <= 1'b0;
    force_entry         = 1'b0;
    power_entered       = 1'b0;
    power_exit_now      = 1'b0;
    sched_drained       <= 1'b0;
    storm_due           = 1'b0;
    storm_issue_q       <= 1'b0;
    storm_left          = 0;
    storm_gap           = 0;
    host_pending_q      <= 0;
    scrub_pending_q     <= 1'b0;
    scrub_line_q        <= 0;
    stage_valid_q       <= 1'b0;
    queue_items.delete();
    queue_size_q        <= 0;
    copy_stall_q        <= 1'b0;
    restart_q           <= 1'b0;
    restart_col_q       <= '0;
    phy_rate_ack        <= 1'b0;
    phy_seq_rate_ack    <= 1'b0;
    phy_rate            = 1'b0;
    rate_count          = 0;
    cpl_q               <= '0;
    fwd_q               <= '0;
    mon_switch          = 1'b0;
    commit_raise        = 1'b0;
    scrub_force         = 1'b0;
    spare_start_raise   = 1'b0;
    pending_seen        = 1'b0;
    hold_seen_q         <= 1'b0;
    train_request       = 1'b0;
    train_flag_q        <= 1'b0;
    train_active        = 1'b0;
    train_deferred      = 1'b0;
    train_left          = 0;
    swap_seen_q         = 1'b0;
    rate_time           = 0;
    for (int col = 0; col < COLUMNS; col++) begin
      copy_expect[col].valid = 1'b0;
      read_open[col]         = 1'b0;
    end
    for (int tag = 0; tag < LMC_COPY_SLOTS; tag++) tag_busy[tag] = 1'b0;
    spare_valid = 1'b0;
  endtask

  // Register block: apply the pending commit
  task automatic step_regs();
    if (regs_seq_commit.valid && !pending_seen) begin
      pending_seen  = 1'b1;
      pending_since = cycle;
      pending_busy  = seq_regs_busy;
    end
    if (seq_regs_commit_apply) begin
      if (!regs_seq_commit.map_change && !regs_seq_commit.switch_set && !pending_busy) begin
        check(cycle == pending_since, $sformatf("plain commit applied %0d cycles late", cycle - pending_since));
      end
      pending_seen = 1'b0;
      check(regs_seq_commit.valid, "apply without a pending commit");
      if (regs_seq_commit.map_change) begin
        // Safe point of the address map, from the model's own occupancy
        check(host_pending_q == 0 && !stage_valid_q && queue_size_q == 0
              && !host_take && !scrub_take && !copy_take,
              "address map applied with a request in the pipeline or queues");
        check(!scrub_pending_q && scrub_line_q == 0, "address map applied with a scrub line open");
        check(seq_host_hold, "address map applied without the host hold");
        map_version = shadow_map_version;
      end
      if (regs_seq_commit.switch_set) begin
        check(init_all_done, "timing set applied before initialization");
        check(stack_sr, "timing set applied outside self-refresh");
        check(!phy_rate_req && phy_rate == cfg_q.timing[regs_seq_commit.new_set].half_rate,
              "timing set applied before the PHY runs at its rate");
        check(seq_sched_quiesce && seq_pwr_block, "timing set applied without quiesce and block");
      end
      if (regs_seq_commit.switch_set) begin
        cfg_q.timing_sel = regs_seq_commit.new_set;
      end
      commits_applied++;
      regs_seq_commit <= '0;
    end else if (commit_raise) begin
      regs_seq_commit <= commit_request;
    end
    commit_raise = 1'b0;
    regs_seq_spare_start <= spare_start_raise ? spare_start_request : '0;
    spare_start_raise = 1'b0;
  endtask

  // PHY rate handshake, with the acknowledge registered at the PHY boundary
  task automatic step_phy();
    phy_seq_rate_ack <= phy_rate_ack;
    if (phy_rate_req && !phy_rate_ack) begin
      check(stack_sr, "rate change requested outside self-refresh");
      if (rate_count == 0) begin
        rate_count    = 1 + $urandom_range(knob_rate_delay_max);
        rate_req_rise = cycle;
      end else if (rate_count == 1) begin
        phy_rate_ack <= 1'b1;
        phy_rate      = phy_rate_half;
        rate_time     = cycle + 1 - rate_req_rise;
        rate_count    = 0;
      end else begin
        rate_count--;
      end
    end else if (!phy_rate_req && phy_rate_ack && chance(60)) begin
      phy_rate_ack <= 1'b0;
    end
  endtask

  // Scheduler: accept, issue, track the stack and quiesce
  task automatic step_sched();
    lmc_row_cmd_t next_issue;
    lmc_timing_t  timing;
    bit           storm_take;
    timing       = cfg_q.timing[cfg_q.timing_sel];
    next_issue   = '0;
    refresh_take = forced_q != '0 && !stack_sr && !stack_pd && !issue_q.valid
                   && (cycle + 1 - last_srx) >= longint'(timing.t_xs) && chance(50);
    storm_take   = storm_due && !seq_sched_cmd.valid && !power_cmd_q.valid && !stack_sr && !stack_pd
                   && !issue_q.valid && (cycle + 1 - last_srx) >= longint'(timing.t_xs);
    if (seq_take) begin
      next_issue = seq_sched_cmd;
    end else if (power_take) begin
      next_issue = power_cmd_q;
    end else if (storm_take) begin
      next_issue.valid = 1'b1;
      next_issue.op    = LMC_ROW_REFPB;
      next_issue.layer = LMC_LAYER_W'(STORM_LAYER);
    end else if (refresh_take) begin
      next_issue.valid = 1'b1;
      next_issue.op    = LMC_ROW_REFPB;
      next_issue.layer = LMC_LAYER_W'(refresh_layer);
    end
    issue_q          <= next_issue;
    issue_from_seq_q <= seq_take;
    storm_issue_q    <= storm_take && !seq_take && !power_take;
    if (!seq_sched_quiesce && exit_owed != '0) begin
      check(1'b0, "switch ended before a refresh that was forced at SRE");
    end
    stall_q <= chance(knob_ready_stall);

    // Commands on the pins this cycle
    if (issue_q.valid) begin
      unique case (issue_q.op)
        LMC_ROW_SRE: begin
          check(!stack_sr && !stack_pd, "SRE while not active");
          stack_sr <= 1'b1;
          last_sre = cycle;
          if (chance(50)) begin
            forced_q <= LMC_LAYERS_MAX'($urandom());
          end
        end
        LMC_ROW_SRX: begin
          check(stack_sr, "SRX outside self-refresh");
          check(phy_rate == cfg_q.timing[cfg_q.timing_sel].half_rate && !phy_rate_ack,
                "SRX with the PHY rate not settled");
          stack_sr <= 1'b0;
          last_srx = cycle;
          power_owned_sr = 1'b0;
          exit_owed = issue_from_seq_q ? forced_q : '0;
        end
        LMC_ROW_REFPB: begin
          if (storm_issue_q) begin
            storm_overlap += storm_left > 0;
            storm_left    = STORM_RFC;
            storm_starts++;
          end else begin
            check(forced_q[issue_q.layer], "refresh of a layer with no request");
          end
          forced_q[issue_q.layer] <= 1'b0;
          exit_refreshes += exit_owed[issue_q.layer];
          exit_owed[issue_q.layer] = 1'b0;
        end
        LMC_ROW_PDE: begin
          stack_pd <= 1'b1;
          last_pde = cycle;
        end
        LMC_ROW_PDX: begin
          stack_pd <= 1'b0;
        end
        LMC_ROW_MRW: begin
          last_mrw = cycle;
          check(exit_owed == '0, "MRW before a refresh that was forced at SRE");
        end
        default: begin
        end
      endcase
    end

    // Force a layer again now and then after SRX, until well past tXS
    if (knob_exit_reforce && seq_sched_quiesce && !stack_sr && last_srx > last_sre
        && (cycle - last_srx) < longint'(timing.t_xs) + 80 && chance(8)) begin
      forced_q[$urandom_range(LMC_LAYERS_MAX - 1)] <= 1'b1;
    end

    // Drain: precharge and burst time, none in power-down, always drained in self-refresh
    if (!seq_sched_quiesce) begin
      quiesce_seen = 1'b0;
      sched_drained <= 1'b0;
    end else begin
      if (!quiesce_seen || stack_pd) begin
        drain_count  = $urandom_range(knob_drain_max);
        quiesce_seen = 1'b1;
        sched_drained <= 1'b0;
      end else if (stack_sr) begin
        sched_drained <= 1'b1;
      end else if (drain_count == 0) begin
        sched_drained <= 1'b1;
      end else begin
        drain_count--;
      end
    end

    // Force a storm refresh every interval, and hold the timer in self-refresh
    if (storm_left > 0) begin
      storm_left--;
    end
    if (storm_take && !seq_take && !power_take) begin
      storm_due = 1'b0;
    end
    if (knob_storm && !stack_sr) begin
      if (storm_gap > 0) begin
        storm_gap--;
      end else begin
        storm_due = 1'b1;
        storm_gap = STORM_INTERVAL - 1;
      end
    end
    sched_issue_active = !seq_sched_quiesce && !stack_sr && !stack_pd;
  endtask

  // Power unit: enters power states unless blocked, sampling the block late.
  // Under the block it leaves power-down and its own self-refresh by itself,
  // as the refresh and power unit does, and keeps that exit presented until
  // the scheduler takes it.
  task automatic step_power();
    bit exit_due;
    block_seen_q <= seq_pwr_block;
    power_exit_q  <= power_take && power_cmd_q.op inside {LMC_ROW_PDX, LMC_ROW_SRX};
    power_issue_q <= power_take;
    exit_due = (stack_pd || (stack_sr && power_owned_sr)) && !power_exit_q;
    if (block_seen_q) begin
      force_entry = 1'b0;
    end
    if (power_take) begin
      power_cmd_q <= '0;
      if (power_cmd_q.op == LMC_ROW_SRE) begin
        power_owned_sr = 1'b1;
      end
      if (power_cmd_q.op inside {LMC_ROW_PDX, LMC_ROW_SRX} && block_seen_q) begin
        power_exits++;
      end
      if (power_cmd_q.op == force_op && knob_power_hold) begin
        power_entered = 1'b1;
      end
    end else if (block_seen_q && power_cmd_q.valid && power_cmd_q.op inside {LMC_ROW_PDX, LMC_ROW_SRX}) begin
      // Keep a presented exit
    end else if (block_seen_q && exit_due) begin
      power_cmd_q.valid      <= 1'b1;
      power_cmd_q.op         <= stack_pd ? LMC_ROW_PDX : LMC_ROW_SRX;
      power_cmd_q.all_layers <= 1'b1;
    end else if (!power_cmd_q.valid && !block_seen_q) begin
      if (!stack_sr && !stack_pd && !issue_q.valid && force_entry) begin
        power_cmd_q.valid      <= 1'b1;
        power_cmd_q.op         <= force_op;
        power_cmd_q.all_layers <= 1'b1;
        force_entry            = 1'b0;
      end else if (!stack_sr && !stack_pd && chance_mille(knob_power_rate)) begin
        power_cmd_q.valid      <= 1'b1;
        power_cmd_q.op         <= chance(50) ? LMC_ROW_PDE : LMC_ROW_SRE;
        power_cmd_q.all_layers <= 1'b1;
      end else if (exit_due && !knob_power_hold && (power_exit_now || chance(5))) begin
        power_cmd_q.valid      <= 1'b1;
        power_cmd_q.op         <= stack_pd ? LMC_ROW_PDX : LMC_ROW_SRX;
        power_cmd_q.all_layers <= 1'b1;
        power_exit_now         = 1'b0;
      end
    end else if (power_cmd_q.valid) begin
      // A command the scheduler did not take is dropped and decided again
      power_cmd_q <= '0;
    end
  endtask

  // Compare a copy write with the line its column last returned
  task automatic check_copy_write(input lmc_int_req_t request);
    int col;
    col = int'(request.dram_addr.col);
    check(request.dram_addr.row == spare_request.entry.spare_row, "copy write to the wrong row");
    check(request.strb == '1, "copy write without full strobes");
    check(copy_expect[col].valid, $sformatf("copy write of column %0d before its line returned", col));
    check(request.poison == copy_expect[col].poison,
          $sformatf("copy write of column %0d poisons %02h, expected %02h", col, request.poison,
                    copy_expect[col].poison));
    for (int word = 0; word < LMC_WORDS; word++) begin
      if (!request.poison[word]) begin
        check(request.data[word*64+:64] == copy_expect[col].data[word*64+:64],
              $sformatf("copy write of column %0d has wrong data in word %0d", col, word));
      end
    end
  endtask

  // Request pipeline: one access per cycle into the stage, then the queue
  task automatic step_pipeline();
    item_t item;
    int    in_flight;

    // Host writes decided for the next access
    if (host_take) begin
      host_pending_q <= host_pending_q - 1 + (chance(knob_host_rate) && !block_host() ? 1 : 0);
    end else begin
      host_pending_q <= host_pending_q + (chance(knob_host_rate) && !block_host() ? 1 : 0);
    end
    // A scrub line stays open from its read until its write-back leaves the scrubber
    if (scrub_take) begin
      scrub_pending_q <= 1'b0;
      scrub_line_q    <= 1 + $urandom_range(30);
    end else begin
      if (scrub_line_q != 0) begin
        scrub_line_q <= scrub_line_q - 1;
      end
      if (!scrub_pending_q && (scrub_force || (scrub_line_q == 0 && chance_mille(knob_scrub_rate)))) begin
        scrub_pending_q <= 1'b1;
      end
    end
    scrub_force = 1'b0;
    copy_stall_q <= chance(knob_copy_stall);
    hold_seen_q  <= seq_host_hold;

    // Stage to queue
    if (stage_valid_q && queue_size_q < int'(QUEUE_CAP)) begin
      check(stage_item.version == map_version, "request crossed an address-map commit in the stage");
      if (stage_item.kind == KIND_COPY_RD && chance(knob_fwd_rate)) begin
        stage_item.forward = 1'b1;
        stage_item.due     = cycle + 1 + $urandom_range(3);
      end
      queue_items.push_back(stage_item);
    end

    // Accept into the stage, in memory order
    if (copy_take || host_take || scrub_take) begin
      item         = '{default: 0};
      item.version = map_version;
      if (copy_take) begin
        item.tag = int'(seq_map_copy_req.tag);
        item.col = int'(seq_map_copy_req.dram_addr.col);
        check(seq_map_copy_req.dram_addr.layer == spare_request.entry.layer
              && {seq_map_copy_req.dram_addr.bank_group, seq_map_copy_req.dram_addr.bank}
                 == spare_request.entry.bank, "copy request to the wrong bank");
        if (seq_map_copy_req.kind == LMC_REQ_COPY_RD) begin
          item.kind = KIND_COPY_RD;
          item.data = mem_source[item.col];
          check(seq_map_copy_req.dram_addr.row == spare_request.entry.row, "copy read of the wrong row");
          check(!tag_busy[item.tag], "copy read reuses a tag still in flight");
          tag_busy[item.tag] = 1'b1;
          read_open[item.col] = 1'b1;
          copy_reads++;
          in_flight = 0;
          for (int col = 0; col < COLUMNS; col++) in_flight += read_open[col];
          check(in_flight <= int'(LMC_COPY_SLOTS), "more than four columns in flight");
        end else begin
          item.kind = KIND_COPY_WR;
          check_copy_write(seq_map_copy_req);
          mem_spare[item.col]        = seq_map_copy_req.data;
          mem_spare_poison[item.col] = seq_map_copy_req.poison;
          read_open[item.col]        = 1'b0;
          copy_writes++;
        end
      end else if (host_take) begin
        item.kind = KIND_HOST;
        if (knob_copy_row) begin
          host_write_to_copy_row();
        end
      end else begin
        item.kind = KIND_SCRUB;
      end
      stage_item = item;
    end
    stage_valid_q <= copy_take || host_take || scrub_take
                     || (stage_valid_q && queue_size_q >= int'(QUEUE_CAP));

    // Next host write target
    // Aim half the writes at the columns around the copy head, where the hazards are
    if (host_take) begin
      if (chance(50)) begin
        host_col_q <= (int'(seq_map_copy_window.next_col) + $urandom_range(5)) % COLUMNS;
      end else begin
        host_col_q <= $urandom_range(COLUMNS - 1);
      end
      host_data_q <= random_line();
    end
    restart_q     <= restart_now;
    restart_col_q <= LMC_COL_W'(host_col_q);

    step_queue();
  endtask

  // The host sees the hold one cycle late, as a registered ready would
  function automatic bit block_host();
    return hold_seen_q;
  endfunction

  // Host write to the row being copied, by the sparing rules
  task automatic host_write_to_copy_row();
    int col;
    col = host_col_q;
    if (spare_valid) begin
      mem_spare[col]        = host_data_q;
      mem_spare_poison[col] = '0;
    end else if (seq_map_copy_window.active && col < int'(seq_map_copy_window.next_col)) begin
      mem_source[col]       = host_data_q;
      mem_spare[col]        = host_data_q;
      mem_spare_poison[col] = '0;
    end else begin
      mem_source[col] = host_data_q;
      if (restart_now) begin
        copy_restarts++;
      end
    end
  endtask

  // Queue: issue entries when the scheduler may, return copy reads
  task automatic step_queue();
    int     pick;
    bit     cpl_sent;
    bit     fwd_sent;
    item_t  item;
    lmc_rd_cpl_t cpl;
    lmc_rd_fwd_t fwd;

    cpl      = '0;
    fwd      = '0;
    cpl_sent = 1'b0;
    fwd_sent = 1'b0;

    // Issue one entry now and then
    if (sched_issue_active && queue_items.size() != 0 && chance(40)) begin
      pick = $urandom_range(queue_items.size() - 1);
      if (!queue_items[pick].issued && !queue_items[pick].forward) begin
        if (queue_items[pick].kind == KIND_COPY_RD) begin
          queue_items[pick].issued = 1'b1;
          queue_items[pick].due    = cycle + 4 + $urandom_range(16);
        end else begin
          queue_items.delete(pick);
        end
      end
    end

    // Return at most one line on each path
    for (int index = 0; index < queue_items.size(); index++) begin
      item = queue_items[index];
      if (item.kind != KIND_COPY_RD || item.due > cycle) begin
        continue;
      end
      if (item.forward && !fwd_sent) begin
        fwd.valid      = 1'b1;
        fwd.tag.kind   = LMC_RET_COPY;
        fwd.tag.index  = LMC_TAG_IDX_W'(item.tag);
        fwd.data       = item.data;
        fwd.resp       = LMC_RESP_OKAY;
        copy_expect[item.col].valid  = 1'b1;
        copy_expect[item.col].data   = item.data;
        copy_expect[item.col].poison = '0;
        if (chance(knob_err_rate / 2)) begin
          fwd.resp   = LMC_RESP_SLVERR;
          fwd.poison = LMC_WORDS'($urandom_range(1, (1 << LMC_WORDS) - 1));
          copy_expect[item.col].poison = fwd.poison;
          errors_seen++;
        end
        fwd_sent = 1'b1;
        tag_busy[item.tag] = 1'b0;
        queue_items.delete(index);
        index--;
      end else if (item.issued && !cpl_sent) begin
        cpl.valid     = 1'b1;
        cpl.tag.kind  = LMC_RET_COPY;
        cpl.tag.index = LMC_TAG_IDX_W'(item.tag);
        cpl.data      = item.data;
        copy_expect[item.col].valid  = 1'b1;
        copy_expect[item.col].data   = item.data;
        copy_expect[item.col].poison = '0;
        if (chance(knob_err_rate)) begin
          errors_seen++;
          unique case ($urandom_range(2))
            0: begin
              cpl.corrected = LMC_WORDS'($urandom());
            end
            1: begin
              cpl.uncorrectable = LMC_WORDS'($urandom()) | LMC_WORDS'(1);
              for (int word = 0; word < LMC_WORDS; word++) begin
                if (cpl.uncorrectable[word]) cpl.data[word*64+:64] = {$urandom(), $urandom()};
              end
              copy_expect[item.col].poison = cpl.uncorrectable;
            end
            default: begin
              cpl.phy_error = 1'b1;
              cpl.data      = random_line();
              copy_expect[item.col].poison = '1;
            end
          endcase
        end
        cpl_sent = 1'b1;
        tag_busy[item.tag] = 1'b0;
        queue_items.delete(index);
        index--;
      end
    end
    cpl_q        <= cpl;
    fwd_q        <= fwd;
    queue_size_q <= queue_items.size();
  endtask

  // Swap and copy bookkeeping
  task automatic step_copy();
    if (seq_map_spare_wr.valid) begin
      check(seq_map_spare_wr.index == spare_request.index, "swap writes the wrong table index");
      check(seq_map_spare_wr.entry.valid && seq_map_spare_wr.entry.row == spare_request.entry.row
            && seq_map_spare_wr.entry.spare_row == spare_request.entry.spare_row
            && seq_map_spare_wr.entry.layer == spare_request.entry.layer
            && seq_map_spare_wr.entry.bank == spare_request.entry.bank, "swap writes the wrong entry");
      check(copy_take && seq_map_copy_req.kind == LMC_REQ_COPY_WR
            && seq_map_copy_req.dram_addr.col == LMC_COL_W'(COLUMNS - 1),
            "swap not in the cycle of the last copy write");
      // Every word of the spare row that is not poisoned holds the source data
      for (int col = 0; col < COLUMNS; col++) begin
        for (int word = 0; word < LMC_WORDS; word++) begin
          if (!mem_spare_poison[col][word]) begin
            check(mem_spare[col][word*64+:64] == mem_source[col][word*64+:64],
                  $sformatf("spare row column %0d word %0d is stale at the swap", col, word));
          end
        end
      end
      spare_valid = 1'b1;
      copies_done++;
    end
  endtask

  // Spare done follows the swap
  task automatic check_spare_done();
    check(seq_regs_spare_done == swap_seen_q, "spare done not in the cycle after the swap");
  endtask

  // Switch monitor: order of the steps, mode-register writes and the budget
  task automatic step_monitor();
    lmc_timing_t timing;
    // A switch held back by training is timed from the end of the training
    if (!mon_switch && regs_seq_commit.valid && regs_seq_commit.switch_set && init_all_done
        && !seq_regs_busy && !train_flag_q) begin
      mon_switch          = 1'b1;
      mon_applied         = 1'b0;
      mon_srx_after_apply = 1'b0;
      mon_valid_time      = cycle;
      mon_quiesced_time   = -1;
      mon_quiesce_time    = -1;
      mon_map             = regs_seq_commit.map_change;
      mon_mrw_count       = 0;
      mon_drain           = 0;
      mon_rate            = 0;
      mon_srx_taken       = 1'b0;
      mon_paid_seen       = 1'b0;
      mon_mrw_presented   = 1'b0;
      rate_time           = 0;
      mon_expected_mrw.delete();
      for (int entry = 0; entry < LMC_MR_ENTRIES; entry++) begin
        if (cfg_q.mrw[regs_seq_commit.new_set][entry].enable) begin
          mon_expected_mrw.push_back(cfg_q.mrw[regs_seq_commit.new_set][entry]);
        end
      end
    end
    if (!mon_switch) begin
      return;
    end
    if (seq_sched_quiesce && mon_quiesce_time < 0) begin
      mon_quiesce_time = cycle;
    end

    // Check the MRW against the forced refreshes seen since SRX was taken
    timing = cfg_q.timing[cfg_q.timing_sel];
    if (seq_sched_cmd.valid && seq_sched_cmd.op == LMC_ROW_MRW && !mon_mrw_presented) begin
      check(mon_srx_taken && mon_paid_seen, "MRW presented before a cycle after SRX with no refresh forced");
      mon_mrw_presented = 1'b1;
    end
    if (mon_srx_taken && forced_layers() == '0) begin
      mon_paid_seen = 1'b1;
    end
    if (mon_srx_taken && forced_layers() != '0 && (cycle - last_srx) >= longint'(timing.t_xs)) begin
      if (mon_mrw_presented) begin
        exit_reforced_after_mrw++;
      end else begin
        exit_forced_cycles++;
      end
    end
    if (seq_take && seq_sched_cmd.op == LMC_ROW_SRX) begin
      mon_srx_taken = 1'b1;
      mon_paid_seen = 1'b0;
    end

    // Check that a presented MRW stays until the scheduler takes it
    if (mon_prev_cmd.valid && mon_prev_cmd.op == LMC_ROW_MRW && !mon_prev_take) begin
      check(seq_sched_cmd == mon_prev_cmd, "presented MRW withdrawn");
    end
    mon_prev_cmd  = seq_sched_cmd;
    mon_prev_take = seq_take;
    if (sched_drained && storm_left == 0 && mon_quiesced_time < 0) begin
      mon_quiesced_time = cycle;
    end
    if (seq_regs_commit_apply) begin
      check(!mon_applied, "second apply in one switch");
      mon_applied = 1'b1;
      mon_rate    = rate_time;
    end
    if (issue_q.valid && issue_q.op == LMC_ROW_SRX && !mon_applied && issue_from_seq_q) begin
      switch_aborts++;
    end
    if (issue_q.valid && issue_q.op == LMC_ROW_SRX && mon_applied) begin
      mon_srx_after_apply = 1'b1;
      mon_srx_time        = cycle;
    end
    if (issue_q.valid && issue_q.op == LMC_ROW_MRW) begin
      check(mon_srx_after_apply, "mode-register write before SRX");
      check(mon_expected_mrw.size() != 0, "more mode-register writes than enabled entries");
      check(issue_q.mr_addr == mon_expected_mrw[0].addr && issue_q.mr_data == mon_expected_mrw[0].data,
            "mode-register write out of table order");
      void'(mon_expected_mrw.pop_front());
      mon_mrw_count++;
    end
    if (mon_applied && mon_srx_after_apply && !seq_sched_quiesce) begin
      check(mon_expected_mrw.size() == 0, "switch ended before every mode-register write");
      check(!stack_sr && !seq_host_hold && !seq_pwr_block, "switch ended with the stack held");
      check(phy_rate == cfg_q.timing[cfg_q.timing_sel].half_rate, "PHY rate differs from the active set");
      timing         = cfg_q.timing[cfg_q.timing_sel];
      // Traffic resumes at the later of the release and tXS after SRX
      mon_total      = ((cycle > mon_srx_time + longint'(timing.t_xs)) ? cycle
                        : mon_srx_time + longint'(timing.t_xs)) - mon_valid_time;
      mon_drain      = (mon_quiesced_time < 0 || mon_quiesce_time < 0) ? 0
                       : mon_quiesced_time - mon_quiesce_time;
      if (!mon_map) begin
        check(int'(mon_total) - int'(timing.t_ckesr) - int'(timing.t_xs) <= int'(SWITCH_BUDGET),
              $sformatf("switch took %0d cycles beyond tCKESR and tXS", int'(mon_total)
                        - int'(timing.t_ckesr) - int'(timing.t_xs)));
        if (int'(mon_total) - int'(timing.t_ckesr) - int'(timing.t_xs) > worst_overhead) begin
          worst_overhead = int'(mon_total) - int'(timing.t_ckesr) - int'(timing.t_xs);
        end
      end
      switches_done++;
      mon_switch = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      env_reset();
    end else begin
      cycle <= cycle + 1;
      check_spare_done();
      swap_seen_q = seq_map_spare_wr.valid;
      step_monitor();
      step_regs();
      step_phy();
      step_sched();
      step_power();
      step_training();
      step_pipeline();
      step_copy();
    end
  end

  // Test sequence
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_idle(input int limit);
    int waited;
    waited = 0;
    while (regs_seq_commit.valid || seq_regs_busy) begin
      @(posedge clk);
      waited++;
      if (waited > limit) fail("commit did not finish");
    end
  endtask

  // Raise a commit in the register model
  task automatic commit(input bit map_change, input bit set_change);
    @(posedge clk);
    if (map_change) begin
      shadow_map_version = map_version + 1;
    end
    shadow_sel                = set_change ? !cfg_q.timing_sel : cfg_q.timing_sel;
    commit_request.valid      = 1'b1;
    commit_request.map_change = map_change;
    commit_request.switch_set = set_change;
    commit_request.new_set    = shadow_sel;
    commit_raise              = 1'b1;
    @(posedge clk);
  endtask

  // Plain commit: applied at the next cycle boundary, checked in the register model
  task automatic test_plain(input int count);
    int applied_before;
    applied_before = commits_applied;
    for (int i = 0; i < count; i++) begin
      wait_idle(10000);
      commit(1'b0, 1'b0);
      wait_cycles(2 + $urandom_range(5));
    end
    wait_idle(100);
    check(commits_applied - applied_before == count, "plain commits lost");
  endtask

  task automatic run_commits(input string name, input int count, input bit map_change, input bit set_change,
                             input int limit);
    int applied_before;
    applied_before = commits_applied;
    for (int i = 0; i < count; i++) begin
      wait_idle(limit);
      randomize_tables();
      commit(map_change, set_change);
      wait_cycles(2);
      wait_idle(limit);
      wait_cycles($urandom_range(40));
    end
    check(commits_applied - applied_before == count, $sformatf("%s: %0d of %0d commits applied", name,
                                                      commits_applied - applied_before, count));
    $display("[%0d] %s: %0d commits applied, %0d switches so far, worst switch %0d cycles beyond tCKESR and tXS",
             cycle, name, count, switches_done, worst_overhead);
  endtask

  // Live sparing copy of one row
  task automatic run_copy(input string name, input int restart_delay, input int limit);
    int start_done;
    int waited;
    int reads_before;
    int writes_before;
    int restarts_before;
    int errors_before;
    reads_before    = copy_reads;
    writes_before   = copy_writes;
    restarts_before = copy_restarts;
    errors_before   = errors_seen;
    knob_restart_delay = restart_delay;
    knob_copy_row      = 1'b1;
    for (int col = 0; col < COLUMNS; col++) begin
      mem_source[col]        = random_line();
      mem_spare[col]         = random_line();
      mem_spare_poison[col]  = '0;
      copy_expect[col].valid = 1'b0;
      read_open[col]         = 1'b0;
    end
    spare_valid = 1'b0;
    start_done  = copies_done;
    @(posedge clk);
    spare_request.valid             = 1'b1;
    spare_request.index             = LMC_SPARE_IDX_W'($urandom());
    spare_request.entry.valid       = 1'b0;
    spare_request.entry.layer       = LMC_LAYER_W'($urandom());
    spare_request.entry.bank        = LMC_BANK_W'($urandom());
    spare_request.entry.row         = LMC_ROW_W'($urandom());
    spare_request.entry.spare_row   = spare_request.entry.row ^ 16'h8000;
    spare_start_request = spare_request;
    spare_start_raise   = 1'b1;
    @(posedge clk);
    waited = 0;
    while (copies_done == start_done) begin
      @(posedge clk);
      waited++;
      if (waited > limit) fail($sformatf("%s: copy did not finish", name));
    end
    wait_cycles(2);
    $display("[%0d] %s: row copied in %0d cycles, %0d reads, %0d writes, %0d restarts, %0d errors",
             cycle, name, waited, copy_reads - reads_before, copy_writes - writes_before,
             copy_restarts - restarts_before, errors_seen - errors_before);
    wait_cycles(50);
    knob_copy_row = 1'b0;
  endtask

  task automatic set_traffic(input int host, input int scrub, input int power);
    knob_host_rate  = host;
    knob_scrub_rate = scrub;
    knob_power_rate = power;
  endtask

  task automatic apply_reset();
    init_all_done = 1'b0;
    rst_n = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Scrub request entering after SRE, or after the rate request, of a map and set change
  task automatic test_slip(input bit after_rate);
    int aborts_before;
    int applied_before;
    set_traffic(0, 0, 0);
    knob_rate_delay_max = 20;
    wait_idle(20000);
    wait_cycles(20);
    cfg_q.timing[!cfg_q.timing_sel].half_rate = !cfg_q.timing[cfg_q.timing_sel].half_rate;
    aborts_before  = switch_aborts;
    applied_before = commits_applied;
    commit(1'b1, 1'b1);
    if (after_rate) begin
      while (!phy_rate_req) @(posedge clk);
    end else begin
      while (!(seq_sched_cmd.valid && seq_sched_cmd.op == LMC_ROW_SRE)) @(posedge clk);
    end
    scrub_force = 1'b1;
    wait_cycles(2);
    wait_idle(20000);
    check(switch_aborts == aborts_before + 1 && commits_applied == applied_before + 1,
          $sformatf("slipped request gave %0d retries and %0d applies", switch_aborts - aborts_before,
                    commits_applied - applied_before));
    if (after_rate) begin
      $display("[%0d] request slipped in during the rate change: rate restored, self-refresh left, then applied",
               cycle);
    end else begin
      $display("[%0d] request slipped in after SRE: self-refresh left unchanged, then applied", cycle);
    end
  endtask

  // Switches while forced refreshes overlap, as at the quarter refresh interval.
  // The scheduler stops starting refreshes only once SRE is pending, so SRE must
  // not wait for every bank to be idle.
  task automatic test_refresh_storm(input int count);
    int     applied_before;
    int     starts_before;
    int     over_refresh;
    longint quiesce_at;
    longint sre_at;
    set_traffic(20, 0, 0);
    knob_drain_max   = 5;
    knob_ready_stall = 0;
    wait_idle(10000);
    knob_storm     = 1'b1;
    applied_before = commits_applied;
    starts_before  = storm_starts;
    over_refresh   = 0;
    for (int i = 0; i < count; i++) begin
      wait_cycles(2 * STORM_INTERVAL + $urandom_range(STORM_INTERVAL));
      while (stack_pd || stack_sr || power_cmd_q.valid) @(posedge clk);
      randomize_tables();
      commit(1'b0, 1'b1);
      while (!seq_sched_quiesce) @(posedge clk);
      quiesce_at = cycle;
      while (!(seq_sched_cmd.valid && seq_sched_cmd.op == LMC_ROW_SRE)) begin
        @(posedge clk);
        if (cycle - quiesce_at > 1000) fail("SRE not presented under overlapping refreshes");
      end
      sre_at = cycle;
      over_refresh += storm_left > 0;
      check(sre_at - quiesce_at >= 4, $sformatf("SRE presented %0d cycles after quiesce", sre_at - quiesce_at));
      check(sre_at - quiesce_at <= 4 + STORM_INTERVAL, $sformatf("SRE presented %0d cycles after quiesce, past the forced refresh",
                                                                 sre_at - quiesce_at));
      wait_idle(5000);
    end
    knob_storm = 1'b0;
    while (storm_due) @(posedge clk);
    check(commits_applied - applied_before == count, "switch lost under overlapping refreshes");
    check(over_refresh > 0, "no SRE was presented while a forced refresh ran");
    $display("[%0d] %0d switches under overlapping refreshes, %0d presented SRE while a refresh ran, %0d refreshes, %0d overlapping",
             cycle, count, over_refresh, storm_starts - starts_before, storm_overlap);
  endtask

  // Switches whose layers are forced again after SRX, as the debt climbs
  // through tXS. The MRW must wait for a cycle with no refresh forced, and
  // once presented it must stay presented while refreshes are forced again.
  task automatic test_exit_pulldown(input int count);
    int applied_before;
    int waits_before;
    int after_before;
    set_traffic(20, 0, 0);
    knob_drain_max    = 5;
    knob_ready_stall  = 10;
    wait_idle(10000);
    knob_exit_reforce = 1'b1;
    applied_before    = commits_applied;
    waits_before      = exit_forced_cycles;
    after_before      = exit_reforced_after_mrw;
    for (int i = 0; i < count; i++) begin
      randomize_tables();
      commit(1'b0, 1'b1);
      wait_cycles(2);
      wait_idle(5000);
      wait_cycles($urandom_range(20));
    end
    knob_exit_reforce = 1'b0;
    check(commits_applied - applied_before == count, "switch lost while refreshes were forced after SRX");
    check(exit_forced_cycles > waits_before, "no MRW waited for a refresh forced after tXS");
    check(exit_reforced_after_mrw > after_before, "no refresh was forced again after the first MRW");
    $display("[%0d] %0d switches with refreshes forced after SRX: %0d cycles of MRW wait past tXS, %0d %s",
             cycle, count, exit_forced_cycles - waits_before, exit_reforced_after_mrw - after_before,
             "forced cycles after the first MRW");
  endtask

  // Switch commits from a few cycles before to well after the power unit
  // presents PDE or SRE. The power unit leaves the state by itself once it sees
  // the block, so the sequencer must wait for an awake stack and never present
  // an exit of its own.
  task automatic test_power_race(input lmc_row_op_e op, input int first_offset, input int last_offset);
    int applied_before;
    int exits_before;
    int entries;
    set_traffic(0, 0, 0);
    knob_drain_max   = 5;
    knob_ready_stall = 0;
    knob_power_hold  = 1'b1;
    applied_before   = commits_applied;
    exits_before     = power_exits;
    entries          = 0;
    for (int offset = first_offset; offset <= last_offset; offset++) begin
      wait_idle(10000);
      while (stack_pd || stack_sr || power_cmd_q.valid || issue_q.valid || queue_size_q != 0
             || host_pending_q != 0) begin
        @(posedge clk);
      end
      wait_cycles(10);
      randomize_tables();
      fork
        begin
          wait_cycles(offset < 0 ? 0 : offset);
          commit(1'b0, 1'b1);
        end
        begin
          wait_cycles(offset < 0 ? -offset : 0);
          force_op    = op;
          force_entry = 1'b1;
        end
      join
      wait_cycles(2);
      wait_idle(5000);
      entries += power_entered;
      power_entered = 1'b0;
      check(!stack_pd && !stack_sr, $sformatf("%s race, commit %0d cycles after the request: stack left asleep",
                                              op.name(), offset));
    end
    knob_power_hold = 1'b0;
    check(commits_applied - applied_before == last_offset - first_offset + 1,
          $sformatf("%s race: %0d of %0d switches applied", op.name(), commits_applied - applied_before,
                    last_offset - first_offset + 1));
    check(entries > 0 && power_exits > exits_before, $sformatf("%s race: the power unit never entered and left", op.name()));
    $display("[%0d] %s race: %0d switches committed %0d to %0d cycles after the request, %0d entries, %0d exits by the power unit",
             cycle, op.name(), last_offset - first_offset + 1, first_offset, last_offset, entries,
             power_exits - exits_before);
  endtask

  // Switch committed while software holds self-refresh. The switch must not
  // start until CTRL.SR_REQ clears. Then the clear, with the power unit's own
  // SRX right after it, is swept from before to after the commit.
  task automatic software_sr_enter();
    wait_idle(10000);
    while (stack_pd || stack_sr || power_cmd_q.valid || issue_q.valid || queue_size_q != 0
           || host_pending_q != 0) begin
      @(posedge clk);
    end
    knob_power_hold        = 1'b1;
    cfg_q.power.sr_request = 1'b1;
    force_op               = LMC_ROW_SRE;
    force_entry            = 1'b1;
    while (!stack_sr) @(posedge clk);
    wait_cycles(20);
    randomize_tables();
  endtask

  task automatic software_sr_clear();
    cfg_q.power.sr_request = 1'b0;
    knob_power_hold        = 1'b0;
    power_exit_now         = 1'b1;
  endtask

  task automatic test_software_sr(input int first_offset, input int last_offset);
    int applied_before;
    set_traffic(0, 0, 0);
    knob_drain_max   = 5;
    knob_ready_stall = 0;
    applied_before   = commits_applied;

    software_sr_enter();
    commit(1'b0, 1'b1);
    wait_cycles(200);
    check(stack_sr && !seq_sched_quiesce && !seq_pwr_block && !seq_sched_cmd.valid && regs_seq_commit.valid,
          "switch started while software holds self-refresh");
    software_sr_clear();
    wait_idle(5000);
    check(!stack_pd && !stack_sr, "software self-refresh: stack left asleep after the held switch");

    for (int offset = first_offset; offset <= last_offset; offset++) begin
      software_sr_enter();
      fork
        begin
          wait_cycles(offset < 0 ? 0 : offset);
          commit(1'b0, 1'b1);
        end
        begin
          wait_cycles(offset < 0 ? -offset : 0);
          software_sr_clear();
        end
      join
      wait_cycles(2);
      wait_idle(5000);
      check(!stack_pd && !stack_sr, $sformatf("software self-refresh, commit %0d cycles after the clear: stack left asleep",
                                              offset));
    end
    power_exit_now = 1'b0;
    check(commits_applied - applied_before == last_offset - first_offset + 2,
          $sformatf("software self-refresh: %0d of %0d switches applied", commits_applied - applied_before,
                    last_offset - first_offset + 2));
    $display("[%0d] software self-refresh: a switch held until CTRL.SR_REQ cleared, %0d committed %0d to %0d cycles after the clear",
             cycle, last_offset - first_offset + 1, first_offset, last_offset);
  endtask

  // Retrain requests from a few cycles before to a few cycles after a switch commit.
  // Whichever is seen first runs first, and the other waits for it to end. Training
  // must never overlap the switch's quiesce, and a commit seen in the same cycle as
  // the request wins.
  task automatic test_training_race(input bit map_change, input int first_offset, input int last_offset);
    int applied_before;
    int trainings_before;
    int deferred_before;
    int switch_waits_before;
    string kind;
    set_traffic(20, 0, 0);
    knob_drain_max      = 5;
    knob_ready_stall    = 0;
    knob_train_max      = 40;
    applied_before      = commits_applied;
    trainings_before    = trainings_done;
    deferred_before     = trainings_deferred;
    switch_waits_before = switches_deferred;
    for (int offset = first_offset; offset <= last_offset; offset++) begin
      wait_idle(20000);
      while (train_request) @(posedge clk);
      wait_cycles(10);
      randomize_tables();
      fork
        begin
          wait_cycles(offset < 0 ? 0 : offset);
          commit(map_change, 1'b1);
        end
        begin
          wait_cycles(offset < 0 ? -offset : 0);
          train_request = 1'b1;
        end
      join
      wait_cycles(2);
      wait_idle(20000);
      while (train_request) @(posedge clk);
    end
    check(commits_applied - applied_before == last_offset - first_offset + 1,
          $sformatf("training race: %0d of %0d switches applied", commits_applied - applied_before,
                    last_offset - first_offset + 1));
    check(trainings_done - trainings_before == last_offset - first_offset + 1, "training race: training lost");
    check(trainings_deferred > deferred_before, "training race: no training waited for a switch");
    check(switches_deferred > switch_waits_before, "training race: no switch waited for a training");
    kind = map_change ? "training race with address map" : "training race";
    $display("[%0d] %s: %0d switches committed %0d to %0d cycles after the retrain request, %0d %s, %0d %s",
             cycle, kind, last_offset - first_offset + 1, first_offset,
             last_offset, trainings_deferred - deferred_before, "trainings waited for a switch",
             switches_deferred - switch_waits_before, "switches waited for a training");
  endtask

  // A switch committed during a long training stays pending, with no quiesce, until it ends
  task automatic test_training_hold();
    int applied_before;
    set_traffic(20, 0, 0);
    knob_train_max = 0;
    wait_idle(20000);
    while (train_request) @(posedge clk);
    applied_before = commits_applied;
    train_request  = 1'b1;
    while (!train_active) @(posedge clk);
    train_left = 400;
    wait_cycles(20);
    commit(1'b0, 1'b1);
    while (train_active) begin
      check(regs_seq_commit.valid && !seq_sched_quiesce && !seq_pwr_block && !seq_sched_cmd.valid,
            "switch started during training");
      @(posedge clk);
    end
    wait_idle(5000);
    check(commits_applied == applied_before + 1, "switch held by training was not applied");
    $display("[%0d] switch committed during a training of 400 cycles held until it ended, then applied", cycle);
  endtask

  // Measure the switch overhead
  task automatic measure_switch(input string name, input bit rate_change, input int drain, input int rate_delay,
                                input bit tables);
    int mrw_entries;
    int beyond;
    knob_drain_max      = drain;
    knob_rate_delay_max = rate_delay;
    knob_ready_stall    = 0;
    set_traffic(0, 0, 0);
    wait_idle(10000);
    wait_cycles(20);
    cfg_q.timing[!cfg_q.timing_sel].half_rate = rate_change ? !cfg_q.timing[cfg_q.timing_sel].half_rate
                                                            : cfg_q.timing[cfg_q.timing_sel].half_rate;
    mrw_entries = 0;
    if (tables) randomize_tables();
    for (int entry = 0; entry < LMC_MR_ENTRIES; entry++) begin
      if (!tables) cfg_q.mrw[!cfg_q.timing_sel][entry].enable = 1'b0;
      mrw_entries += cfg_q.mrw[!cfg_q.timing_sel][entry].enable;
    end
    commit(1'b0, 1'b1);
    wait_cycles(2);
    wait_idle(10000);
    beyond = int'(mon_total) - 95;
    $display("[%0d] %s: %0d cycles beyond tCKESR and tXS (drain %0d, PHY rate change %0d, %0d MRW at tMRD 3)",
             cycle, name, beyond, mon_drain, rate_change ? mon_rate : 0, mrw_entries);
    check(beyond <= int'(SWITCH_BUDGET), "switch over its budget");
  endtask

  initial begin
    knob_drain_max       = 20;
    knob_rate_delay_max  = 30;
    knob_ready_stall     = 20;
    knob_copy_stall      = 20;
    knob_fwd_rate        = 30;
    knob_err_rate        = 15;
    knob_restart_delay   = 0;
    knob_copy_row        = 1'b0;
    knob_storm           = 1'b0;
    knob_exit_reforce    = 1'b0;
    knob_power_hold      = 1'b0;
    knob_train_rate      = 0;
    knob_train_max       = 40;
    init_all_done        = 1'b0;
    set_traffic(0, 0, 0);
    rst_n = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    $display("[%0d] out of reset", cycle);

    // Before initialization completes a set change waits for it
    set_traffic(30, 0, 0);
    test_plain(4);
    run_commits("before init, address map", 3, 1'b1, 1'b0, 2000);
    commit(1'b0, 1'b1);
    wait_cycles(200);
    check(regs_seq_commit.valid && !stack_sr && !seq_sched_quiesce && !phy_rate_req,
          "set change ran before initialization completed");
    $display("[%0d] set change held until initialization completes", cycle);

    // Initialized
    phy_rate      = phy_rate_half;
    init_all_done = 1'b1;
    wait_idle(2000);
    check(switches_done == 1, "held set change did not run as a switch");
    test_plain(20);
    $display("[%0d] plain commits applied at the next cycle boundary", cycle);

    set_traffic(40, 0, 0);
    run_commits("address map under traffic", 10, 1'b1, 1'b0, 20000);
    set_traffic(40, 20, 0);
    run_commits("address map with scrub", 10, 1'b1, 1'b0, 20000);

    set_traffic(50, 0, 0);
    run_commits("switch under traffic", 20, 1'b0, 1'b1, 20000);

    // Power-down and self-refresh entered by the power unit just before or after the commit
    test_power_race(LMC_ROW_PDE, -6, 12);
    test_power_race(LMC_ROW_SRE, -6, 16);
    test_software_sr(-4, 8);
    knob_ready_stall = 20;
    knob_drain_max   = 20;

    set_traffic(10, 0, 30);
    run_commits("switch with power states", 40, 1'b0, 1'b1, 20000);
    set_traffic(40, 40, 10);
    run_commits("switch with address map", 20, 1'b1, 1'b1, 40000);
    $display("[%0d] %0d switches, %0d exits from self-refresh without a change", cycle, switches_done,
             switch_aborts);

    // Retraining requested around switch commits, then at random beside them
    test_training_hold();
    test_training_race(1'b0, -6, 6);
    test_training_race(1'b1, -6, 6);
    knob_train_rate  = 4;
    knob_train_max   = 60;
    knob_ready_stall = 20;
    knob_drain_max   = 20;
    set_traffic(30, 10, 20);
    run_commits("switch with retraining", 20, 1'b0, 1'b1, 40000);
    run_commits("switch and address map with retraining", 10, 1'b1, 1'b1, 40000);
    knob_train_rate = 0;
    while (train_request) @(posedge clk);
    $display("[%0d] %0d trainings so far, none overlapping a switch", cycle, trainings_done);

    // Forced refreshes that never leave every bank idle
    test_refresh_storm(8);

    // Refreshes forced again after SRX hold the mode-register writes back
    test_exit_pulldown(12);

    // A request that slips into the pipeline during a map and set change
    test_slip(1'b0);
    test_slip(1'b1);

    // Budget: the sequencer alone, then with drain, rate change and tables
    measure_switch("switch, immediate answers", 1'b0, 0, 0, 1'b0);
    measure_switch("switch and rate change, immediate answers", 1'b1, 0, 0, 1'b0);
    measure_switch("switch with tables", 1'b0, 10, 0, 1'b1);
    measure_switch("switch and rate change with tables", 1'b1, 20, 30, 1'b1);

    // Live sparing
    knob_drain_max      = 20;
    knob_rate_delay_max = 30;
    knob_ready_stall    = 20;
    set_traffic(40, 0, 0);
    run_copy("copy, restart in the same cycle", 0, 50000);
    run_copy("copy, restart one cycle later", 1, 50000);
    knob_err_rate = 40;
    run_copy("copy with read errors", 0, 50000);
    knob_err_rate   = 15;
    knob_copy_stall = 60;
    knob_fwd_rate   = 70;
    run_copy("copy with backpressure and forwarding", 1, 80000);
    knob_copy_stall = 20;
    knob_fwd_rate   = 30;

    // Copy with commits running beside it
    fork
      run_copy("copy beside commits", 1, 100000);
      begin
        run_commits("commits beside a copy", 6, 1'b0, 1'b1, 40000);
        run_commits("map commits beside a copy", 3, 1'b1, 1'b0, 40000);
      end
    join

    // Reset in the middle of a switch and of a copy
    set_traffic(30, 0, 0);
    wait_idle(10000);
    commit(1'b0, 1'b1);
    while (!stack_sr) @(posedge clk);
    apply_reset();
    wait_cycles(2);
    check(!seq_sched_quiesce && !seq_pwr_block && !seq_host_hold && !phy_rate_req && !seq_regs_busy
          && !seq_map_copy_valid && !seq_map_copy_window.active, "outputs not idle after reset");
    $display("[%0d] reset during a switch: outputs idle", cycle);
    init_all_done = 1'b1;
    phy_rate      = phy_rate_half;
    run_commits("switch after reset", 2, 1'b0, 1'b1, 20000);
    fork
      begin
        wait_cycles(300);
        apply_reset();
      end
      begin
        spare_request.valid = 1'b1;
        spare_start_request = spare_request;
        spare_start_raise   = 1'b1;
        @(posedge clk);
      end
    join
    wait_cycles(2);
    check(!seq_map_copy_valid && !seq_map_copy_window.active, "copy still running after reset");
    run_copy("copy after reset", 0, 50000);

    check(exit_refreshes > 0, "no switch left self-refresh with a forced refresh owed");
    $display("[%0d] %0d commits, %0d switches, %0d copies, %0d refreshes owed at exit, %0d checks", cycle,
             commits_applied, switches_done, copies_done, exit_refreshes, checks);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    fail("watchdog expired");
  end

endmodule

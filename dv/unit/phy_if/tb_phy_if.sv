// PHY interface unit testbench

module tb_phy_if;
  import lmc_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic   clk;
  logic   rst_n;
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Device ports
  lmc_cfg_t                                 cfg;
  logic                                     regs_init_start;
  logic [3:0]                               init_regs_state;
  logic                                     init_all_done;
  logic                                     init_host_open;
  lmc_row_cmd_t                             init_sched_cmd;
  logic                                     sched_init_ready;
  logic                                     init_sched_quiesce;
  logic                                     sched_all_quiesced;
  logic                                     pwr_init_debt_clear;
  logic                                     init_pwr_training;
  bit                                       debt_clear_q;
  bit                                       retrain_ack_d1;
  int                                       debt_count;
  lmc_cmd_issue_t                           sched_all_cmd;
  lmc_beat_t [LMC_LANES-1:0]                slot_phy_wr_beat;
  lmc_beat_t [LMC_LANES-1:0]                phy_slot_rd_beat;
  logic                                     slot_phy_frame_start;
  logic [1:0]                               phy_row_valid;
  logic [1:0][3:0]                          phy_row_op;
  logic [1:0]                               phy_row_all_layers;
  logic [1:0][LMC_LAYER_W-1:0]              phy_row_layer;
  logic [1:0][LMC_BANK_W-1:0]               phy_row_bank;
  logic [1:0][LMC_ROW_W-1:0]                phy_row_addr;
  logic [1:0][7:0]                          phy_row_mr_addr;
  logic [1:0][7:0]                          phy_row_mr_data;
  logic                                     phy_col_valid;
  logic                                     phy_col_write;
  logic                                     phy_col_auto_pre;
  logic [LMC_LAYER_W-1:0]                   phy_col_layer;
  logic                                     phy_col_layer_group;
  logic [LMC_BANK_W-1:0]                    phy_col_bank;
  logic [LMC_COL_W-1:0]                     phy_col_addr;
  logic [LMC_LANES-1:0][LMC_BEAT_BITS-1:0]  phy_wr_data;
  logic [LMC_LANES-1:0][LMC_BEAT_CHECK-1:0] phy_wr_check;
  logic [LMC_LANES-1:0][LMC_BEAT_WORDS-1:0] phy_wr_mask;
  logic [LMC_LANES-1:0]                     phy_wr_valid;
  logic [LMC_LANES-1:0][LMC_BEAT_BITS-1:0]  phy_rd_data;
  logic [LMC_LANES-1:0][LMC_BEAT_CHECK-1:0] phy_rd_check;
  logic [LMC_LANES-1:0]                     phy_rd_valid;
  logic                                     phy_frame_start;
  logic                                     phy_init_done;
  logic                                     phy_train_req;
  logic                                     phy_train_ack;
  logic                                     phy_train_done;
  logic                                     phy_retrain_req;
  logic                                     phy_retrain_ack;
  logic                                     phy_retrain_done;
  logic                                     phy_rate_ack;
  logic                                     phy_seq_rate_ack;
  logic [1:0]                               phy_temp_rate;
  logic [1:0]                               phy_pwr_temp_rate;

  lmc_phy_if dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg                  (cfg),
    .regs_init_start      (regs_init_start),
    .init_regs_state      (init_regs_state),
    .init_all_done        (init_all_done),
    .init_host_open       (init_host_open),
    .init_sched_cmd       (init_sched_cmd),
    .sched_init_ready     (sched_init_ready),
    .init_sched_quiesce   (init_sched_quiesce),
    .sched_all_quiesced   (sched_all_quiesced),
    .pwr_init_debt_clear  (pwr_init_debt_clear),
    .init_pwr_training    (init_pwr_training),
    .bank_pwr_powerdown   (1'b0),
    .bank_pwr_selfrefresh (1'b0),
    .pwr_all_active       (1'b1),
    .bank_init_quiet      (1'b1),
    .seq_init_switch      (1'b0),
    .init_seq_training    (),
    .sched_all_cmd        (sched_all_cmd),
    .slot_phy_wr_beat     (slot_phy_wr_beat),
    .phy_slot_rd_beat     (phy_slot_rd_beat),
    .slot_phy_frame_start (slot_phy_frame_start),
    .phy_row_valid        (phy_row_valid),
    .phy_row_op           (phy_row_op),
    .phy_row_all_layers   (phy_row_all_layers),
    .phy_row_layer        (phy_row_layer),
    .phy_row_bank         (phy_row_bank),
    .phy_row_addr         (phy_row_addr),
    .phy_row_mr_addr      (phy_row_mr_addr),
    .phy_row_mr_data      (phy_row_mr_data),
    .phy_col_valid        (phy_col_valid),
    .phy_col_write        (phy_col_write),
    .phy_col_auto_pre     (phy_col_auto_pre),
    .phy_col_layer        (phy_col_layer),
    .phy_col_layer_group  (phy_col_layer_group),
    .phy_col_bank         (phy_col_bank),
    .phy_col_addr         (phy_col_addr),
    .phy_wr_data          (phy_wr_data),
    .phy_wr_check         (phy_wr_check),
    .phy_wr_mask          (phy_wr_mask),
    .phy_wr_valid         (phy_wr_valid),
    .phy_rd_data          (phy_rd_data),
    .phy_rd_check         (phy_rd_check),
    .phy_rd_valid         (phy_rd_valid),
    .phy_frame_start      (phy_frame_start),
    .phy_init_done        (phy_init_done),
    .phy_train_req        (phy_train_req),
    .phy_train_ack        (phy_train_ack),
    .phy_train_done       (phy_train_done),
    .phy_retrain_req      (phy_retrain_req),
    .phy_retrain_ack      (phy_retrain_ack),
    .phy_retrain_done     (phy_retrain_done),
    .phy_rate_ack         (phy_rate_ack),
    .phy_seq_rate_ack     (phy_seq_rate_ack),
    .phy_temp_rate        (phy_temp_rate),
    .phy_pwr_temp_rate    (phy_pwr_temp_rate)
  );

  int checks = 0;

  task automatic fail(input string message);
    $display("init state %0d, done %0d, train %0d/%0d, retrain %0d/%0d, quiesce %0d", init_regs_state,
             init_all_done, phy_train_req, phy_train_ack, phy_retrain_req, phy_retrain_ack, init_sched_quiesce);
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

  // Environment: scheduler stand-in, PHY model, data lanes
  bit          traffic_on;        // random commands on the scheduler register
  bit          phy_ready_q;       // PHY has finished its own power-up
  int          train_count;
  int          retrain_count;
  int          retrain_drop;
  bit          retrain_wanted;
  bit          retrain_active;
  int          quiesce_count;
  lmc_row_cmd_t init_issue_q;     // init command accepted last cycle
  lmc_cmd_issue_t traffic_q;
  bit          stall_q;

  // Expected mode-register writes and init bookkeeping
  lmc_mrw_t    expect_mrw[$];
  longint      last_mrw_cycle;
  bit          training_seen;
  bit          refresh_seen;
  longint      train_done_cycle;
  longint      refresh_cycle;
  longint      retrain_ack_cycle;
  longint      quiesce_cycle;
  int          retrains_done = 0;
  int          inits_done = 0;

  // Previous-cycle lanes for the capture check
  bit                                      started_q;

  // Status pins of the last two cycles, for the boundary register checks
  bit          train_done_d1;
  bit          train_done_d2;
  bit          retrain_done_d1;
  bit          retrain_done_d2;
  bit          retrain_ack_at_done;
  bit          rate_ack_d1;
  logic [1:0]  temp_rate_d1;
  bit          train_armed;

  assign sched_init_ready = init_sched_cmd.valid && !stall_q && !init_issue_q.valid;

  // Scheduler register: the init command wins over traffic
  always_comb begin
    sched_all_cmd = traffic_q;
    if (init_issue_q.valid) begin
      sched_all_cmd        = '0;
      sched_all_cmd.row[0] = init_issue_q;
    end
  end

  function automatic lmc_cmd_issue_t random_traffic();
    lmc_cmd_issue_t command;
    command = '0;
    for (int port = 0; port < 2; port++) begin
      command.row[port].valid = chance(30);
      command.row[port].op    = chance(50) ? LMC_ROW_ACT : LMC_ROW_PRE;
      command.row[port].layer = LMC_LAYER_W'($urandom());
      command.row[port].bank  = LMC_BANK_W'($urandom());
      command.row[port].row   = LMC_ROW_W'($urandom());
    end
    command.col.valid     = chance(40);
    command.col.write     = chance(50);
    command.col.auto_pre  = chance(20);
    command.col.layer     = LMC_LAYER_W'($urandom());
    command.col.bank      = LMC_BANK_W'($urandom());
    command.col.col       = LMC_COL_W'($urandom());
    command.col_src       = lmc_col_src_e'($urandom_range(2));
    command.col_entry     = LMC_WR_IDX_W'($urandom());
    return command;
  endfunction

  task automatic env_reset();
    init_issue_q   <= '0;
    traffic_q      <= '0;
    stall_q        <= 1'b0;
    phy_ready_q    <= 1'b0;
    phy_train_ack  <= 1'b0;
    phy_train_done <= 1'b0;
    phy_retrain_req  <= 1'b0;
    phy_retrain_done <= 1'b0;
    sched_all_quiesced <= 1'b0;
    pwr_init_debt_clear <= 1'b0;
    debt_clear_q   = 1'b0;
    retrain_ack_d1 = 1'b0;
    debt_count     = 0;
    train_count    = 0;
    retrain_count  = 0;
    retrain_drop   = 0;
    retrain_active = 1'b0;
    quiesce_count  = 0;
    training_seen  = 1'b0;
    refresh_seen   = 1'b0;
    last_mrw_cycle = -1000;
    started_q      = 1'b0;
    train_done_d1  = 1'b0;
    train_done_d2  = 1'b0;
    retrain_done_d1 = 1'b0;
    retrain_done_d2 = 1'b0;
    retrain_ack_at_done = 1'b0;
    rate_ack_d1    = 1'b0;
    temp_rate_d1   = '0;
    train_armed    = 1'b1;
    phy_rate_ack   <= 1'b0;
    phy_temp_rate  <= '0;
    expect_mrw.delete();
    for (int entry = 0; entry < LMC_MR_ENTRIES; entry++) begin
      if (cfg.mrw[cfg.timing_sel][entry].enable) expect_mrw.push_back(cfg.mrw[cfg.timing_sel][entry]);
    end
  endtask

  // Scheduler: accept init commands, put random traffic on the register after init
  task automatic step_sched();
    init_issue_q <= sched_init_ready ? init_sched_cmd : '0;
    stall_q      <= chance(30);
    if (traffic_on && init_all_done && !phy_retrain_ack && !init_sched_quiesce) begin
      traffic_q <= random_traffic();
    end else if (init_sched_quiesce && !phy_retrain_ack && !sched_all_quiesced) begin
      // Precharges only, until quiesced
      traffic_q                  <= '0;
      traffic_q.row[0].valid     <= chance(20);
      traffic_q.row[0].op        <= LMC_ROW_PRE;
    end else begin
      traffic_q <= '0;
    end

    // Pay off the refresh debt at a random time, before or after the quiesce
    if (!init_sched_quiesce) begin
      debt_count = $urandom_range(15);
      pwr_init_debt_clear <= chance(50);
    end else if (debt_count == 0) begin
      pwr_init_debt_clear <= 1'b1;
    end else begin
      debt_count--;
    end

    // Quiesced some cycles after the request
    if (!init_sched_quiesce) begin
      quiesce_count = 2 + $urandom_range(10);
      sched_all_quiesced <= 1'b0;
    end else if (quiesce_count == 0) begin
      sched_all_quiesced <= 1'b1;
    end else begin
      quiesce_count--;
    end
  endtask

  // PHY: power-up, training and retraining handshakes
  task automatic step_phy();
    phy_train_done   <= 1'b0;
    phy_retrain_done <= 1'b0;
    if (started_q && !phy_ready_q && chance(10)) begin
      phy_ready_q <= 1'b1;
    end
    // A request still high after the done pulse is the old one, so wait for it to fall
    if (!phy_train_req) begin
      train_armed = 1'b1;
    end
    if (phy_train_req && train_armed && !phy_train_ack && !phy_train_done && chance(30)) begin
      phy_train_ack <= 1'b1;
      train_count   = 5 + $urandom_range(20);
      train_armed   = 1'b0;
    end else if (phy_train_ack) begin
      if (train_count == 0) begin
        phy_train_ack  <= 1'b0;
        phy_train_done <= 1'b1;
      end else begin
        train_count--;
      end
    end
    // The acknowledge stays high for a cycle after done, which is not a new grant
    if (retrain_wanted && !phy_retrain_req) begin
      phy_retrain_req <= 1'b1;
      retrain_count   = 5 + $urandom_range(20);
      retrain_wanted  = 1'b0;
      retrain_active  = 1'b1;
    end else if (retrain_active && phy_retrain_req && phy_retrain_ack && !phy_retrain_done) begin
      if (retrain_count == 0) begin
        retrain_active = 1'b0;
        phy_retrain_done <= 1'b1;
        // Some PHYs drop the request a little after the done pulse
        retrain_drop = $urandom_range(2);
        phy_retrain_req  <= retrain_drop != 0;
      end else begin
        retrain_count--;
      end
    end else if (phy_retrain_req && retrain_drop != 0) begin
      retrain_drop--;
      phy_retrain_req <= retrain_drop != 0;
    end
  endtask

  assign phy_init_done = phy_ready_q;

  // Data lanes: random traffic both ways
  task automatic step_lanes();
    for (int lane = 0; lane < LMC_LANES; lane++) begin
      phy_rd_valid[lane]               <= chance(50);
      phy_rd_data[lane]                <= {$urandom(), $urandom(), $urandom(), $urandom()};
      phy_rd_check[lane]               <= LMC_BEAT_CHECK'($urandom());
      slot_phy_wr_beat[lane].valid     <= init_all_done && chance(50);
      slot_phy_wr_beat[lane].data      <= {$urandom(), $urandom(), $urandom(), $urandom()};
      slot_phy_wr_beat[lane].check     <= LMC_BEAT_CHECK'($urandom());
      slot_phy_wr_beat[lane].mask      <= LMC_BEAT_WORDS'($urandom());
    end
    slot_phy_frame_start <= chance(50);
    phy_rate_ack         <= chance(50);
    phy_temp_rate        <= 2'($urandom());
  endtask

  // Checks on the pins, written from the interface rules
  task automatic step_check();
    // Read lanes pass through unchanged, once initialization has started
    for (int lane = 0; lane < LMC_LANES; lane++) begin
      check(phy_slot_rd_beat[lane].valid == (phy_rd_valid[lane] && started_q), "read valid not passed through");
      if (phy_slot_rd_beat[lane].valid) begin
        check(phy_slot_rd_beat[lane].data == phy_rd_data[lane] && phy_slot_rd_beat[lane].check == phy_rd_check[lane],
              "read lane data not passed through");
      end
      check(phy_wr_valid[lane] == (slot_phy_wr_beat[lane].valid && init_regs_state > 4'd1),
            "write valid not passed through");
      check(phy_wr_data[lane] == slot_phy_wr_beat[lane].data && phy_wr_check[lane] == slot_phy_wr_beat[lane].check
            && phy_wr_mask[lane] == slot_phy_wr_beat[lane].mask, "write lane not passed through");
    end
    check(phy_frame_start == (slot_phy_frame_start && started_q), "frame start not gated by init start");

    // Command pins follow the scheduler register once the stack is up
    if (init_regs_state <= 4'd1) begin
      check(phy_row_valid == '0 && !phy_col_valid, "command before the PHY is ready");
    end else begin
      for (int port = 0; port < 2; port++) begin
        check(phy_row_valid[port] == sched_all_cmd.row[port].valid
              && phy_row_op[port] == sched_all_cmd.row[port].op
              && phy_row_all_layers[port] == sched_all_cmd.row[port].all_layers
              && phy_row_layer[port] == sched_all_cmd.row[port].layer
              && phy_row_bank[port] == sched_all_cmd.row[port].bank
              && phy_row_addr[port] == sched_all_cmd.row[port].row
              && phy_row_mr_addr[port] == sched_all_cmd.row[port].mr_addr
              && phy_row_mr_data[port] == sched_all_cmd.row[port].mr_data, "row pins differ from the scheduler");
      end
      check(phy_col_valid == sched_all_cmd.col.valid && phy_col_write == sched_all_cmd.col.write
            && phy_col_auto_pre == sched_all_cmd.col.auto_pre && phy_col_layer == sched_all_cmd.col.layer
            && phy_col_layer_group == sched_all_cmd.col.layer_group && phy_col_bank == sched_all_cmd.col.bank
            && phy_col_addr == sched_all_cmd.col.col, "column pins differ from the scheduler");
    end

    // Initialization order on the pins
    if (phy_row_valid[0] && phy_row_op[0] == LMC_ROW_MRW) begin
      check(!init_all_done && !training_seen, "MRW outside its initialization step");
      check(expect_mrw.size() != 0, "more MRW than enabled table entries");
      check(phy_row_mr_addr[0] == expect_mrw[0].addr && phy_row_mr_data[0] == expect_mrw[0].data
            && phy_row_all_layers[0], "MRW out of table order");
      void'(expect_mrw.pop_front());
      last_mrw_cycle = cycle;
    end
    if (phy_train_req && !training_seen) begin
      training_seen = 1'b1;
      check(expect_mrw.size() == 0, "training before every MRW");
      check(cycle - last_mrw_cycle >= longint'(cfg.timing[cfg.timing_sel].t_mrd),
            "training requested within tMRD of the last MRW");
    end
    if (phy_train_req || phy_train_ack) begin
      check(phy_row_valid == '0 && !phy_col_valid, "command during training");
    end
    if (phy_train_done) begin
      train_done_cycle = cycle;
    end
    if (phy_row_valid[0] && phy_row_op[0] == LMC_ROW_REFAB && !init_all_done) begin
      check(training_seen && !phy_train_req && !refresh_seen && phy_row_all_layers[0],
            "closing refresh out of order");
      refresh_seen  = 1'b1;
      refresh_cycle = cycle;
    end
    if (!init_all_done) begin
      check(!init_host_open, "host opened before initialization");
    end
    if (init_all_done && !refresh_seen) begin
      fail("initialization done without the closing refresh");
    end
    check(init_host_open == init_all_done, "host open differs from init done");

    // Retraining: acknowledged only once quiesced, no access while acknowledged
    if (init_sched_quiesce && quiesce_cycle < 0) begin
      quiesce_cycle = cycle;
    end
    if (!init_sched_quiesce) begin
      quiesce_cycle = -1;
    end
    // Status inputs reach other units one cycle later, through the boundary register
    check(phy_seq_rate_ack == rate_ack_d1, "rate acknowledge not registered once");
    check(phy_pwr_temp_rate == temp_rate_d1, "temperature rate not registered once");
    rate_ack_d1  = phy_rate_ack;
    temp_rate_d1 = phy_temp_rate;

    // Training request and retraining acknowledge fall in the second cycle after done
    if (train_done_d1) begin
      check(phy_train_req, "training request fell in the cycle after done");
    end
    if (train_done_d2) begin
      check(!phy_train_req, "training request still high in the second cycle after done");
    end
    if (retrain_done_d1) begin
      check(phy_retrain_ack == retrain_ack_at_done, "retraining acknowledge changed in the cycle after done");
    end
    if (retrain_done_d2) begin
      check(!phy_retrain_ack, "retraining acknowledge still high in the second cycle after done");
    end
    train_done_d2   = train_done_d1;
    train_done_d1   = phy_train_done;
    retrain_done_d2 = retrain_done_d1;
    retrain_done_d1 = phy_retrain_done;
    if (phy_retrain_done) begin
      retrain_ack_at_done = phy_retrain_ack;
    end

    // The grant decision one cycle earlier saw the debt clear
    if (phy_retrain_ack && !retrain_ack_d1) begin
      check(debt_clear_q, "retraining acknowledged with refresh debt owed");
    end
    if (init_pwr_training) begin
      check(init_sched_quiesce, "refresh held for training outside a quiesce");
    end
    debt_clear_q   = pwr_init_debt_clear;
    retrain_ack_d1 = phy_retrain_ack;
    if (phy_retrain_ack) begin
      check(init_pwr_training || retrain_done_d2, "refresh not held while the PHY retrains");
      check(init_sched_quiesce && sched_all_quiesced, "retraining acknowledged before quiesced");
      check(!phy_col_valid && phy_row_valid == '0, "command while the PHY retrains");
    end
    if (phy_retrain_done) begin
      retrains_done++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      env_reset();
    end else begin
      cycle <= cycle + 1;
      step_check();
      if (regs_init_start) begin
        started_q = 1'b1;
      end
      step_sched();
      step_phy();
      step_lanes();
    end
  end

  // Test sequence
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic randomize_cfg();
    cfg = '0;
    cfg.timing_sel = 1'($urandom());
    for (int set = 0; set < 2; set++) begin
      cfg.timing[set].t_mrd = 8'(1 + $urandom_range(6));
      for (int entry = 0; entry < LMC_MR_ENTRIES; entry++) begin
        cfg.mrw[set][entry].enable = chance(60);
        cfg.mrw[set][entry].addr   = 8'($urandom());
        cfg.mrw[set][entry].data   = 8'($urandom());
      end
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    regs_init_start = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_init(input string name);
    int waited;
    wait_cycles($urandom_range(20));
    @(negedge clk);
    regs_init_start = 1'b1;
    @(negedge clk);
    regs_init_start = 1'b0;
    waited = 0;
    while (!init_all_done) begin
      @(posedge clk);
      waited++;
      if (waited > 5000) fail($sformatf("%s: initialization did not finish", name));
    end
    inits_done++;
    $display("[%0d] %s: initialization done after %0d cycles, init state %0d", cycle, name, waited,
             init_regs_state);
  endtask

  task automatic run_retrain(input int count);
    int retrains_before;
    retrains_before = retrains_done;
    for (int i = 0; i < count; i++) begin
      wait_cycles(20 + $urandom_range(50));
      retrain_wanted = 1'b1;
      while (retrains_done == retrains_before + i) @(posedge clk);

      // The done pulse passes the boundary register first
      @(posedge clk);
      check(!init_sched_quiesce && !phy_retrain_ack, "retraining held the scheduler after done");
      wait_cycles(5);
      check(!init_sched_quiesce && !phy_retrain_ack && init_regs_state == LMC_INIT_DONE, "retraining did not release");
    end
    $display("[%0d] %0d retrainings, quiesce released after each", cycle, count);
  endtask

  initial begin
    traffic_on     = 1'b0;
    retrain_wanted = 1'b0;
    quiesce_cycle  = -1;
    regs_init_start = 1'b0;
    randomize_cfg();
    rst_n = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    $display("[%0d] out of reset", cycle);

    // Nothing before init start, even with the PHY's data lanes busy
    wait_cycles(50);
    check(init_regs_state == 4'd0 && !phy_train_req, "sequence started without init start");

    for (int round = 0; round < 20; round++) begin
      randomize_cfg();
      do_reset();
      run_init($sformatf("init %0d", round));
      traffic_on = 1'b1;
      run_retrain(3);
      traffic_on = 1'b0;
    end

    // Reset in the middle of initialization, then a clean one
    randomize_cfg();
    do_reset();
    @(negedge clk);
    regs_init_start = 1'b1;
    @(negedge clk);
    regs_init_start = 1'b0;
    while (!phy_train_req) @(posedge clk);
    do_reset();
    wait_cycles(2);
    check(init_regs_state == 4'd0 && !phy_train_req && !init_all_done && phy_row_valid == '0,
          "state survived a reset during training");
    $display("[%0d] reset during training: back to idle", cycle);
    run_init("init after reset");

    $display("[%0d] %0d initializations, %0d retrainings, %0d checks", cycle, inits_done, retrains_done, checks);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    fail("watchdog expired");
  end

endmodule

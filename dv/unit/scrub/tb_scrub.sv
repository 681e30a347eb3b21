// Patrol scrub unit testbench

module tb_scrub;
  import lmc_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic   clk;
  logic   rst_n;
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  lmc_cfg_t       cfg;
  logic           init_all_done;
  lmc_int_req_t   scrub_map_req;
  logic           scrub_map_valid;
  logic           map_scrub_ready;
  lmc_rd_cpl_t    slot_all_cpl;
  lmc_dram_addr_t slot_scrub_addr;
  lmc_rd_fwd_t    queue_all_fwd;
  lmc_err_event_t scrub_regs_err;
  logic           scrub_seq_idle;

  lmc_scrub dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg             (cfg),
    .init_all_done   (init_all_done),
    .scrub_map_req   (scrub_map_req),
    .scrub_map_valid (scrub_map_valid),
    .map_scrub_ready (map_scrub_ready),
    .slot_all_cpl    (slot_all_cpl),
    .slot_scrub_addr (slot_scrub_addr),
    .queue_all_fwd   (queue_all_fwd),
    .scrub_regs_err  (scrub_regs_err),
    .scrub_seq_idle  (scrub_seq_idle)
  );

  int checks = 0;

  task automatic fail(input string message);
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

  function automatic logic [LMC_LINE_BITS-1:0] random_line();
    logic [LMC_LINE_BITS-1:0] line;
    for (int i = 0; i < LMC_LINE_BITS / 32; i++) line[i*32+:32] = $urandom();
    return line;
  endfunction

  // Reference address map: each DRAM address bit copies the block bit its select names
  function automatic lmc_dram_addr_t reference_map(input logic [LMC_BLOCK_W-1:0] block);
    lmc_dram_addr_t addr;
    logic [LMC_LAYER_W+LMC_BG_W+LMC_BA_W+LMC_ROW_W+LMC_COL_W-1:0] flat;
    logic [LMC_BLOCK_SEL_W-1:0] selects[$];
    for (int i = 0; i < LMC_COL_W; i++) selects.push_back(cfg.map.col_sel[i]);
    for (int i = 0; i < LMC_ROW_W; i++) selects.push_back(cfg.map.row_sel[i]);
    for (int i = 0; i < LMC_BA_W; i++) selects.push_back(cfg.map.bank_sel[i]);
    for (int i = 0; i < LMC_BG_W; i++) selects.push_back(cfg.map.bank_group_sel[i]);
    for (int i = 0; i < LMC_LAYER_W; i++) selects.push_back(cfg.map.layer_sel[i]);
    // The select arrays count up from bit 0, and the flat address is {layer, bg, bank, row, col}
    for (int bit_index = 0; bit_index < $bits(flat); bit_index++) begin
      flat[bit_index] = (int'(selects[bit_index]) < LMC_BLOCK_W) ? block[selects[bit_index]] : 1'b0;
    end
    addr = flat;
    return addr;
  endfunction

  // Environment: pipeline stand-in that answers scrub reads
  typedef struct {
    logic [LMC_BLOCK_W-1:0] block;
    longint                 due;
    bit                     forward;
  } read_t;

  read_t  outstanding[$];
  bit     stall_q;
  bit     enable_q;
  int     ready_percent;
  int     error_percent;
  int     forward_percent;

  // Expectations of the line in service
  logic [LMC_BLOCK_W-1:0]   expect_block;
  longint                   last_launch;
  bit                       launched;
  bit                       wb_expected;
  logic [LMC_LINE_BITS-1:0] wb_data;
  logic [LMC_WORDS-1:0]     wb_words;
  bit                       err_expected;
  lmc_err_event_t           err_expect;
  bit                       req_seen_q;
  int                       lines = 0;
  int                       writebacks = 0;
  int                       events = 0;
  int                       wraps = 0;
  int                       idle_cycles = 0;
  int                       spared_events = 0;

  assign map_scrub_ready = !stall_q;

  function automatic logic [LMC_BLOCK_W-1:0] next_block(input logic [LMC_BLOCK_W-1:0] block);
    logic [LMC_BLOCK_W:0] limit;
    limit = (LMC_BLOCK_W + 1)'(1) << cfg.map.capacity_log2;
    if ({1'b0, block} + 1 >= limit) begin
      wraps++;
      return '0;
    end
    return block + 1'b1;
  endfunction

  task automatic env_reset();
    outstanding.delete();
    stall_q       <= 1'b0;
    slot_all_cpl    <= '0;
    slot_scrub_addr <= '0;
    queue_all_fwd   <= '0;
    expect_block  = '0;
    launched      = 1'b0;
    last_launch   = -1000000;
    wb_expected   = 1'b0;
    err_expected  = 1'b0;
    req_seen_q    = 1'b0;
    enable_q      = 1'b0;
  endtask

  // Check requests against the walk, the interval and the expected write-back
  task automatic step_requests();
    // Idle only with no read waiting, outstanding or owing its write-back
    if (scrub_map_valid || outstanding.size() != 0 || wb_expected) begin
      check(!scrub_seq_idle, "scrubber idle with a line in flight");
    end
    idle_cycles += scrub_seq_idle;

    if (scrub_map_valid && !req_seen_q) begin
      req_seen_q = 1'b1;
      if (scrub_map_req.kind == LMC_REQ_SCRUB_RD) begin
        check(init_all_done && enable_q, "scrub read while not enabled");
        check(!wb_expected && outstanding.size() == 0, "scrub read with the previous line unfinished");
        check(scrub_map_req.block == expect_block,
              $sformatf("scrub read of block %0h, expected %0h", scrub_map_req.block, expect_block));
        check(cycle - last_launch >= longint'(cfg.scrub.interval), "scrub reads closer than the interval");
        last_launch = cycle;
        launched    = 1'b1;
      end else begin
        check(scrub_map_req.kind == LMC_REQ_SCRUB_WB, "unknown scrub request kind");
        check(wb_expected, "write-back without a corrected word");
        check(scrub_map_req.block == expect_block, "write-back to the wrong block");
        for (int word = 0; word < LMC_WORDS; word++) begin
          check(scrub_map_req.strb[word*8+:8] == {8{wb_words[word]}}, "write-back strobes wrong");
          if (wb_words[word]) begin
            check(scrub_map_req.data[word*64+:64] == wb_data[word*64+:64], "write-back data wrong");
          end
        end
      end
    end
    if (scrub_map_valid && map_scrub_ready) begin
      req_seen_q = 1'b0;
      if (scrub_map_req.kind == LMC_REQ_SCRUB_RD) begin
        outstanding.push_back('{block: scrub_map_req.block, due: cycle + 2 + $urandom_range(20),
                                forward: chance(forward_percent)});
      end else begin
        writebacks++;
        wb_expected  = 1'b0;
        expect_block = next_block(expect_block);
        lines++;
      end
    end
    stall_q  <= !chance(ready_percent);
    enable_q = cfg.scrub.enable;
  endtask

  // Answer the outstanding read and predict what the scrubber must do
  task automatic step_answers();
    lmc_rd_cpl_t    cpl;
    lmc_rd_fwd_t    fwd;
    lmc_dram_addr_t accessed;
    cpl      = '0;
    fwd      = '0;
    accessed = lmc_dram_addr_t'($bits(lmc_dram_addr_t)'($urandom()));
    if (outstanding.size() != 0 && outstanding[0].due <= cycle) begin
      if (outstanding[0].forward) begin
        fwd.valid     = 1'b1;
        fwd.tag.kind  = LMC_RET_SCRUB;
        fwd.data      = random_line();
        expect_block  = next_block(expect_block);
        lines++;
      end else begin
        // The slot engine reports the address read, which is a spare row when the line is spared
        accessed = reference_map(outstanding[0].block);
        if (chance(30)) begin
          accessed.row = LMC_ROW_W'($urandom());
        end
        cpl.valid    = 1'b1;
        cpl.tag.kind = LMC_RET_SCRUB;
        cpl.data     = random_line();
        if (chance(error_percent)) begin
          cpl.corrected     = LMC_WORDS'($urandom());
          cpl.uncorrectable = chance(30) ? LMC_WORDS'($urandom()) & ~cpl.corrected : '0;
          cpl.poisoned      = chance(50) ? LMC_WORDS'($urandom()) & cpl.uncorrectable : '0;
          cpl.phy_error     = chance(10);
        end
        wb_words = cpl.phy_error ? '0 : cpl.corrected;
        wb_data  = cpl.data;
        if (wb_words != '0) begin
          wb_expected = 1'b1;
        end else begin
          expect_block = next_block(expect_block);
          lines++;
        end
        // Poisoned words are known already and give no event
        err_expected = !cpl.phy_error
                       && (cpl.corrected != '0 || (cpl.uncorrectable & ~cpl.poisoned) != '0);
        err_expect   = '0;
        err_expect.valid = err_expected;
        err_expect.addr  = accessed;
        spared_events   += err_expected && accessed != reference_map(outstanding[0].block);
        if ((cpl.uncorrectable & ~cpl.poisoned) != '0) begin
          err_expect.kind  = LMC_ERR_SCRUB_UE;
          err_expect.words = cpl.uncorrectable & ~cpl.poisoned;
        end else begin
          err_expect.kind  = LMC_ERR_SCRUB_CE;
          err_expect.words = cpl.corrected;
        end
      end
      void'(outstanding.pop_front());
    end else if (chance(5)) begin
      // Answers of other kinds pass by
      cpl.valid    = 1'b1;
      cpl.tag.kind = chance(50) ? LMC_RET_HOST : LMC_RET_COPY;
      cpl.corrected = '1;
      fwd.valid    = chance(50);
      fwd.tag.kind = LMC_RET_FILL;
    end
    slot_all_cpl    <= cpl;
    slot_scrub_addr <= accessed;
    queue_all_fwd   <= fwd;
  endtask

  // Error events follow their line by one cycle
  task automatic step_events();
    if (scrub_regs_err.valid) begin
      check(err_expected, "unexpected scrub error event");
      check(scrub_regs_err.kind == err_expect.kind && scrub_regs_err.words == err_expect.words,
            "scrub error event kind or words wrong");
      check(scrub_regs_err.addr == err_expect.addr, "scrub error event address wrong");
      err_expected = 1'b0;
      events++;
    end else if (err_expected && !slot_all_cpl.valid) begin
      fail("scrub error event missing");
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      env_reset();
    end else begin
      cycle <= cycle + 1;
      step_events();
      step_requests();
      step_answers();
    end
  end

  // Test sequence
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic random_map();
    int order[$];
    for (int i = 0; i < LMC_BLOCK_W; i++) order.push_back(i);
    order.shuffle();
    for (int i = 0; i < LMC_COL_W; i++) cfg.map.col_sel[i] = LMC_BLOCK_SEL_W'(order.pop_front());
    for (int i = 0; i < LMC_BA_W; i++) cfg.map.bank_sel[i] = LMC_BLOCK_SEL_W'(order.pop_front());
    for (int i = 0; i < LMC_BG_W; i++) cfg.map.bank_group_sel[i] = LMC_BLOCK_SEL_W'(order.pop_front());
    for (int i = 0; i < LMC_LAYER_W; i++) begin
      cfg.map.layer_sel[i] = chance(30) ? LMC_MAP_SEL_ZERO : LMC_BLOCK_SEL_W'(order.pop_front());
    end
    for (int i = 0; i < LMC_ROW_W; i++) begin
      cfg.map.row_sel[i] = (order.size() != 0) ? LMC_BLOCK_SEL_W'(order.pop_front()) : LMC_MAP_SEL_ZERO;
    end
  endtask

  task automatic run_lines(input string name, input int count);
    int start;
    int waited;
    start  = lines;
    waited = 0;
    while (lines < start + count) begin
      @(posedge clk);
      waited++;
      if (waited > 100000) fail($sformatf("%s: scrub stopped", name));
    end
    $display("[%0d] %s: %0d lines, %0d write-backs, %0d events, %0d wraps so far", cycle, name, count,
             writebacks, events, wraps);
  endtask

  initial begin
    cfg             = '0;
    random_map();
    cfg.map.capacity_log2 = 6'd4;
    cfg.scrub.enable      = 1'b1;
    cfg.scrub.interval    = 20'd8;
    init_all_done   = 1'b0;
    ready_percent   = 70;
    error_percent   = 40;
    forward_percent = 15;
    rst_n = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    $display("[%0d] out of reset", cycle);

    // Nothing before initialization completes
    wait_cycles(100);
    check(!launched, "scrub read before initialization");
    init_all_done = 1'b1;

    run_lines("16 blocks, interval 8", 40);
    check(wraps >= 2, "walk did not wrap at the capacity");

    // Back-to-back lines, heavy backpressure
    cfg.scrub.interval = 20'd0;
    ready_percent      = 20;
    run_lines("interval 0, backpressure", 60);

    // Capacity lowered below the pointer in the middle of the walk
    cfg.map.capacity_log2 = 6'd10;
    ready_percent         = 90;
    run_lines("1024 blocks", 300);
    @(negedge clk);
    cfg.scrub.enable = 1'b0;
    wait_cycles(100);
    check(expect_block >= 8, "walk did not pass block 8");
    cfg.map.capacity_log2 = 6'd3;
    expect_block          = '0;
    cfg.scrub.enable      = 1'b1;
    run_lines("capacity lowered below the walk", 30);

    // Disabled scrub stops after its line, enabled again it continues
    @(negedge clk);
    cfg.scrub.enable = 1'b0;
    wait_cycles(100);
    begin
      int idle_start;
      idle_start = lines;
      wait_cycles(300);
      check(lines == idle_start, "scrub ran while disabled");
    end
    cfg.scrub.enable = 1'b1;
    random_map();
    cfg.map.capacity_log2 = 6'd34;
    run_lines("full capacity, new map", 100);

    // Reset in the middle of a line, then the walk starts again at block 0
    wait (outstanding.size() != 0);
    @(negedge clk);
    rst_n         = 1'b0;
    init_all_done = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(50);
    check(!launched && !scrub_map_valid && !scrub_regs_err.valid, "scrub active after reset before init");
    init_all_done = 1'b1;
    run_lines("after reset", 20);

    check(idle_cycles > 0, "scrubber never reported idle");
    check(spared_events > 0, "no event from a spared line was checked");
    $display("[%0d] %0d lines, %0d write-backs, %0d events (%0d from spare rows), %0d idle cycles, %0d checks",
             cycle, lines, writebacks, events, spared_events, idle_cycles, checks);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    fail("watchdog expired");
  end

endmodule

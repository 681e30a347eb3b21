// Loimaa-MC top-level testbench

`include "lmc_stack_access.svh"

module tb_top
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;
  import lmc_tests_pkg::*;
#(
  parameter int unsigned RD_ENTRIES = LMC_RD_ENTRIES,
  parameter int unsigned WR_ENTRIES = LMC_WR_ENTRIES
);

  logic clk;
  logic pclk;
  logic rst_n;
  logic preset_n;

  lmc_axi_if u_axi (
    .clk  (clk),
    .rst_n(rst_n)
  );

  lmc_apb_if u_apb (
    .pclk    (pclk),
    .preset_n(preset_n)
  );

  // PHY wires between the controller and the stack model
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
  logic                                     phy_rate_req;
  logic                                     phy_rate_half;
  logic                                     phy_rate_ack;
  logic [1:0]                               phy_temp_rate;
  logic                                     irq;

  // Run the core clock at 3.0 ns and the APB clock at 5.0 ns with an unrelated phase
  initial begin
    clk = 1'b0;
    forever #1.5ns clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    #0.7ns;
    forever #2.5ns pclk = ~pclk;
  end

  // Count core cycles
  always @(posedge clk) begin
    core_cycle <= core_cycle + 1;
  end

  // A gate-level netlist has no parameters, so the override is dropped there and its depth
  // reaches the checks through +rd_entries and +wr_entries alone
  /* verilator lint_off PINNOTFOUND */
  lmc_top #(
    .RD_ENTRIES (RD_ENTRIES),
    .WR_ENTRIES (WR_ENTRIES)
  ) u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pclk                (pclk),
    .preset_n            (preset_n),
    .axi_awid            (u_axi.awid),
    .axi_awaddr          (u_axi.awaddr),
    .axi_awlen           (u_axi.awlen),
    .axi_awsize          (u_axi.awsize),
    .axi_awburst         (u_axi.awburst),
    .axi_awlock          (u_axi.awlock),
    .axi_awcache         (u_axi.awcache),
    .axi_awprot          (u_axi.awprot),
    .axi_awqos           (u_axi.awqos),
    .axi_awvalid         (u_axi.awvalid),
    .axi_awready         (u_axi.awready),
    .axi_wdata           (u_axi.wdata),
    .axi_wstrb           (u_axi.wstrb),
    .axi_wlast           (u_axi.wlast),
    .axi_wvalid          (u_axi.wvalid),
    .axi_wready          (u_axi.wready),
    .axi_bid             (u_axi.bid),
    .axi_bresp           (u_axi.bresp),
    .axi_bvalid          (u_axi.bvalid),
    .axi_bready          (u_axi.bready),
    .axi_arid            (u_axi.arid),
    .axi_araddr          (u_axi.araddr),
    .axi_arlen           (u_axi.arlen),
    .axi_arsize          (u_axi.arsize),
    .axi_arburst         (u_axi.arburst),
    .axi_arlock          (u_axi.arlock),
    .axi_arcache         (u_axi.arcache),
    .axi_arprot          (u_axi.arprot),
    .axi_arqos           (u_axi.arqos),
    .axi_arvalid         (u_axi.arvalid),
    .axi_arready         (u_axi.arready),
    .axi_rid             (u_axi.rid),
    .axi_rdata           (u_axi.rdata),
    .axi_rresp           (u_axi.rresp),
    .axi_rlast           (u_axi.rlast),
    .axi_rvalid          (u_axi.rvalid),
    .axi_rready          (u_axi.rready),
    .apb_psel            (u_apb.psel),
    .apb_penable         (u_apb.penable),
    .apb_pwrite          (u_apb.pwrite),
    .apb_paddr           (u_apb.paddr),
    .apb_pwdata          (u_apb.pwdata),
    .apb_prdata          (u_apb.prdata),
    .apb_pready          (u_apb.pready),
    .apb_pslverr         (u_apb.pslverr),
    .phy_row_valid       (phy_row_valid),
    .phy_row_op          (phy_row_op),
    .phy_row_all_layers  (phy_row_all_layers),
    .phy_row_layer       (phy_row_layer),
    .phy_row_bank        (phy_row_bank),
    .phy_row_addr        (phy_row_addr),
    .phy_row_mr_addr     (phy_row_mr_addr),
    .phy_row_mr_data     (phy_row_mr_data),
    .phy_col_valid       (phy_col_valid),
    .phy_col_write       (phy_col_write),
    .phy_col_auto_pre    (phy_col_auto_pre),
    .phy_col_layer       (phy_col_layer),
    .phy_col_layer_group (phy_col_layer_group),
    .phy_col_bank        (phy_col_bank),
    .phy_col_addr        (phy_col_addr),
    .phy_wr_data         (phy_wr_data),
    .phy_wr_check        (phy_wr_check),
    .phy_wr_mask         (phy_wr_mask),
    .phy_wr_valid        (phy_wr_valid),
    .phy_rd_data         (phy_rd_data),
    .phy_rd_check        (phy_rd_check),
    .phy_rd_valid        (phy_rd_valid),
    .phy_frame_start     (phy_frame_start),
    .phy_init_done       (phy_init_done),
    .phy_train_req       (phy_train_req),
    .phy_train_ack       (phy_train_ack),
    .phy_train_done      (phy_train_done),
    .phy_retrain_req     (phy_retrain_req),
    .phy_retrain_ack     (phy_retrain_ack),
    .phy_retrain_done    (phy_retrain_done),
    .phy_rate_req        (phy_rate_req),
    .phy_rate_half       (phy_rate_half),
    .phy_rate_ack        (phy_rate_ack),
    .phy_temp_rate       (phy_temp_rate),
    .irq                 (irq)
  );
  /* verilator lint_on PINNOTFOUND */

  lmc_stack_model u_stack (
    .clk                 (clk),
    .rst_n               (rst_n),
    .phy_row_valid       (phy_row_valid),
    .phy_row_op          (phy_row_op),
    .phy_row_all_layers  (phy_row_all_layers),
    .phy_row_layer       (phy_row_layer),
    .phy_row_bank        (phy_row_bank),
    .phy_row_addr        (phy_row_addr),
    .phy_row_mr_addr     (phy_row_mr_addr),
    .phy_row_mr_data     (phy_row_mr_data),
    .phy_col_valid       (phy_col_valid),
    .phy_col_write       (phy_col_write),
    .phy_col_auto_pre    (phy_col_auto_pre),
    .phy_col_layer       (phy_col_layer),
    .phy_col_layer_group (phy_col_layer_group),
    .phy_col_bank        (phy_col_bank),
    .phy_col_addr        (phy_col_addr),
    .phy_wr_data         (phy_wr_data),
    .phy_wr_check        (phy_wr_check),
    .phy_wr_mask         (phy_wr_mask),
    .phy_wr_valid        (phy_wr_valid),
    .phy_rd_data         (phy_rd_data),
    .phy_rd_check        (phy_rd_check),
    .phy_rd_valid        (phy_rd_valid),
    .phy_frame_start     (phy_frame_start),
    .phy_init_done       (phy_init_done),
    .phy_train_req       (phy_train_req),
    .phy_train_ack       (phy_train_ack),
    .phy_train_done      (phy_train_done),
    .phy_retrain_req     (phy_retrain_req),
    .phy_retrain_ack     (phy_retrain_ack),
    .phy_retrain_done    (phy_retrain_done),
    .phy_rate_req        (phy_rate_req),
    .phy_rate_half       (phy_rate_half),
    .phy_rate_ack        (phy_rate_ack),
    .phy_temp_rate       (phy_temp_rate)
  );

  // Stack model access for the tests
  `LMC_STACK_ACCESS(lmc_stack_access, u_stack)

  // Resets, clocks and pins for the tests
  bit init_start_seen;

  class lmc_board_access extends lmc_board;
    virtual task core_reset(input bit level);
      rst_n <= level;
    endtask
    virtual task apb_reset(input bit level);
      preset_n <= level;
    endtask
    virtual task core_cycles(input int unsigned count);
      repeat (count) @(posedge clk);
    endtask
    virtual task core_negedge();
      @(negedge clk);
    endtask
    virtual task pclk_cycles(input int unsigned count);
      repeat (count) @(posedge pclk);
    endtask
    virtual function bit irq();
      return tb_top.irq;
    endfunction
    virtual function void init_started(input bit started);
      init_start_seen = started;
    endfunction
  endclass

  lmc_phy_monitor phy_monitor;
  lmc_env         env;

  // Record PHY commands
  always @(posedge clk) begin
    if (phy_monitor != null && rst_n) begin
      for (int port = 0; port < 2; port++) begin
        if (phy_row_valid[port]) begin
          phy_monitor.row_command(phy_row_op[port], phy_row_all_layers[port], phy_row_layer[port],
                                  phy_row_bank[port], phy_row_addr[port]);
        end
      end
      if (phy_col_valid) begin
        phy_monitor.col_command(phy_col_write, phy_col_auto_pre, phy_col_layer, phy_col_bank, phy_col_addr);
      end
      if (phy_frame_start) begin
        phy_monitor.frame_start_cycle = core_cycle;
      end
    end
  end

  // Track the core reset as the top level sees it
  int unsigned reset_age;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_age <= 0;
    end else if (reset_age < 3) begin
      reset_age <= reset_age + 1;
    end
  end

  // Check ports that must be quiet in reset and before initialization
  bit early_ready_seen;

  // Skip the power-up cycles, because a flop whose reset input starts low sees no edge in simulation
  always @(posedge clk) begin
    bit in_reset;
    bit port_open;
    if (core_cycle >= 2) begin
      in_reset = !rst_n || reset_age < 2;
      if (in_reset && (u_axi.awready !== 1'b0 || u_axi.wready !== 1'b0 || u_axi.arready !== 1'b0 ||
                       u_axi.bvalid !== 1'b0 || u_axi.rvalid !== 1'b0 || irq !== 1'b0)) begin
        report_error($sformatf("AXI or irq not low while the core is in reset: awready %b wready %b arready %b bvalid %b rvalid %b irq %b",
                               u_axi.awready, u_axi.wready, u_axi.arready, u_axi.bvalid, u_axi.rvalid, irq));
      end
      if ((in_reset || !init_start_seen) &&
          (phy_row_valid !== '0 || phy_col_valid !== 1'b0 || phy_wr_valid !== '0 || phy_frame_start !== 1'b0 ||
           phy_train_req !== 1'b0 || phy_retrain_ack !== 1'b0 || phy_rate_req !== 1'b0 || phy_rate_half !== 1'b0)) begin
        report_error($sformatf("PHY output not low before initialization starts (%s): row %b col %b wr %b frame %b train %b retrain %b rate %b half %b",
                               choose(in_reset, "in reset", "after reset"), phy_row_valid, phy_col_valid, phy_wr_valid,
                               phy_frame_start, phy_train_req, phy_retrain_ack, phy_rate_req, phy_rate_half));
      end
      // The port may open in the cycle after the closing all-layer refresh
      port_open = phy_monitor != null && phy_monitor.init_refab_cycle >= 0 && env != null &&
                  core_cycle > phy_monitor.init_refab_cycle;
      // Compare with the set the stack model holds active, because a switch changes the rate in self-refresh
      if (!in_reset && port_open && !u_stack.in_self_refresh() && phy_rate_half != u_stack.expected_rate_half()) begin
        report_error($sformatf("phy_rate_half is %0d with timing set %0d selected", phy_rate_half,
                               u_stack.active_set()));
      end
      if (in_reset) begin
        early_ready_seen = 1'b0;
      end else if (env != null && env.check_port_open && !port_open && !early_ready_seen &&
                   (u_axi.awready || u_axi.wready || u_axi.arready)) begin
        early_ready_seen = 1'b1;
        report_error($sformatf("AXI ready high (aw %0d, w %0d, ar %0d) before initialization completes: initial REFAB in cycle %0d, tRFCab %0d",
                               u_axi.awready, u_axi.wready, u_axi.arready,
                               phy_monitor == null ? -1 : phy_monitor.init_refab_cycle,
                               env == null ? 0 : env.cfg.active_timing().t_rfcab));
      end
    end
  end

  initial begin
    string           name;
    int              seed;
    lmc_stack_access stack;
    lmc_board_access board;
    lmc_test         test;
    rst_n           = 1'b1;
    preset_n        = 1'b1;
    core_cycle      = 0;
    init_start_seen = 1'b0;
    if (!$value$plusargs("test=%s", name)) begin
      name = "random_indep4";
    end
    if (!$value$plusargs("verilator+seed+%d", seed)) begin
      seed = 0;
    end

    // Refuse a build of other depth without the depth plusargs, because the checks take 64 then.
    // A plusarg that differs from the parameter fails the boot read of REG_QUEUES instead, since a
    // gate-level netlist keeps the depth of its synthesis whatever the parameter says.
    if ((!$test$plusargs("rd_entries=") && RD_ENTRIES != 32'(queue_entries("rd_entries"))) ||
        (!$test$plusargs("wr_entries=") && WR_ENTRIES != 32'(queue_entries("wr_entries")))) begin
      $display("TEST FAILED: this testbench has %0d read and %0d write entries and needs +rd_entries=%0d +wr_entries=%0d",
               RD_ENTRIES, WR_ENTRIES, RD_ENTRIES, WR_ENTRIES);
      $fatal(1);
    end
    $display("queue depth: %0d read and %0d write entries, testbench parameters %0d and %0d",
             queue_entries("rd_entries"), queue_entries("wr_entries"), RD_ENTRIES, WR_ENTRIES);
    stack       = new();
    board       = new();
    phy_monitor = new();
    phy_monitor.reset();
    env = new(u_axi, u_apb, stack, board, phy_monitor);
    test = lmc_test_factory(name);
    if (test == null) begin
      $display("TEST FAILED: unknown test %s", name);
      $fatal(1);
    end
    test.env = env;

    // Give both resets a falling edge before the first clock edge
    #0.1ns;
    rst_n    = 1'b0;
    preset_n = 1'b0;
    $display("test %s starting, seed %0d", name, seed);
    test.run();
    if (error_count == 0 && stack.violations() == 0) begin
      $display("TEST PASSED");
    end else begin
      if (error_count == 0) begin
        first_error = "stack model violations";
      end
      $display("TEST FAILED: %s (%0d scoreboard errors, %0d stack model violations)", first_error, error_count,
               stack.violations());
      $fatal(1);
    end
    $finish;
  end

  // Fail a hung test
  longint unsigned watchdog_limit;
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) begin
      watchdog_limit = 400000;
    end
    wait (core_cycle >= watchdog_limit);
    $display("TEST FAILED: watchdog expired after %0d cycles", watchdog_limit);
    $fatal(1);
  end

endmodule

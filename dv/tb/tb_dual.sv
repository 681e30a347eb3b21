// Two controllers on one APB bus

`include "lmc_stack_access.svh"

module tb_dual;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;
  import lmc_dual_tests_pkg::*;

  logic       clk;
  logic       pclk;
  logic [1:0] rst_n;
  logic [1:0] preset_n;
  logic [1:0] irq;

  lmc_axi_if u_axi_a (
    .clk  (clk),
    .rst_n(rst_n[0])
  );

  lmc_axi_if u_axi_b (
    .clk  (clk),
    .rst_n(rst_n[1])
  );

  // Each master drives its own view, and the views meet on one bus with one select per instance
  lmc_apb_if u_apb_a (
    .pclk    (pclk),
    .preset_n(preset_n[0])
  );

  lmc_apb_if u_apb_b (
    .pclk    (pclk),
    .preset_n(preset_n[1])
  );

  logic        bus_penable;
  logic        bus_pwrite;
  logic [11:0] bus_paddr;
  logic [31:0] bus_pwdata;
  logic [31:0] bus_prdata;
  logic        bus_pready;
  logic        bus_pslverr;
  logic [1:0][31:0] slave_prdata;
  logic [1:0]       slave_pready;
  logic [1:0]       slave_pslverr;

  // Idle views drive zeros, so the bus is the OR of both
  assign bus_penable = u_apb_a.penable | u_apb_b.penable;
  assign bus_pwrite  = u_apb_a.pwrite | u_apb_b.pwrite;
  assign bus_paddr   = u_apb_a.paddr | u_apb_b.paddr;
  assign bus_pwdata  = u_apb_a.pwdata | u_apb_b.pwdata;

  // Return the selected slave's response
  assign bus_prdata  = u_apb_a.psel ? slave_prdata[0] : u_apb_b.psel ? slave_prdata[1] : '0;
  assign bus_pready  = u_apb_a.psel ? slave_pready[0] : u_apb_b.psel ? slave_pready[1] : 1'b0;
  assign bus_pslverr = u_apb_a.psel ? slave_pslverr[0] : u_apb_b.psel ? slave_pslverr[1] : 1'b0;
  assign u_apb_a.prdata  = bus_prdata;
  assign u_apb_a.pready  = bus_pready;
  assign u_apb_a.pslverr = bus_pslverr;
  assign u_apb_b.prdata  = bus_prdata;
  assign u_apb_b.pready  = bus_pready;
  assign u_apb_b.pslverr = bus_pslverr;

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

  always @(posedge clk) begin
    core_cycle <= core_cycle + 1;
  end

  // Check that the bus carries one transfer at a time
  always @(posedge pclk) begin
    if (u_apb_a.psel && u_apb_b.psel) begin
      report_error("both APB selects high");
    end
  end

  lmc_dual_side u_side_a (
    .clk        (clk),
    .rst_n      (rst_n[0]),
    .pclk       (pclk),
    .preset_n   (preset_n[0]),
    .axi        (u_axi_a),
    .apb_psel   (u_apb_a.psel),
    .apb_penable(bus_penable),
    .apb_pwrite (bus_pwrite),
    .apb_paddr  (bus_paddr),
    .apb_pwdata (bus_pwdata),
    .apb_prdata (slave_prdata[0]),
    .apb_pready (slave_pready[0]),
    .apb_pslverr(slave_pslverr[0]),
    .irq        (irq[0])
  );

  lmc_dual_side u_side_b (
    .clk        (clk),
    .rst_n      (rst_n[1]),
    .pclk       (pclk),
    .preset_n   (preset_n[1]),
    .axi        (u_axi_b),
    .apb_psel   (u_apb_b.psel),
    .apb_penable(bus_penable),
    .apb_pwrite (bus_pwrite),
    .apb_paddr  (bus_paddr),
    .apb_pwdata (bus_pwdata),
    .apb_prdata (slave_prdata[1]),
    .apb_pready (slave_pready[1]),
    .apb_pslverr(slave_pslverr[1]),
    .irq        (irq[1])
  );

  `LMC_STACK_ACCESS(lmc_stack_access_a, u_side_a.u_stack)
  `LMC_STACK_ACCESS(lmc_stack_access_b, u_side_b.u_stack)

  // Resets and pins of one side
  class lmc_dual_board extends lmc_board;
    int unsigned side;

    function new(input int unsigned side);
      this.side = side;
    endfunction
    virtual task core_reset(input bit level);
      rst_n[side] <= level;
    endtask
    virtual task apb_reset(input bit level);
      preset_n[side] <= level;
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
      return tb_dual.irq[side];
    endfunction
    virtual function void init_started(input bit started);
    endfunction
  endclass

  initial begin
    string             name;
    int                seed;
    lmc_stack_access_a stack_a;
    lmc_stack_access_b stack_b;
    lmc_dual_board     board_a;
    lmc_dual_board     board_b;
    lmc_phy_monitor    monitor_a;
    lmc_phy_monitor    monitor_b;
    lmc_env            env_a;
    lmc_env            env_b;
    lmc_dual_test      test;
    rst_n      = 2'b11;
    preset_n   = 2'b11;
    core_cycle = 0;
    if (!$value$plusargs("test=%s", name)) begin
      name = "dual_sibling_throughput";
    end
    if (!$value$plusargs("verilator+seed+%d", seed)) begin
      seed = 0;
    end
    stack_a   = new();
    stack_b   = new();
    board_a   = new(0);
    board_b   = new(1);
    monitor_a = new();
    monitor_b = new();
    monitor_a.reset();
    monitor_b.reset();
    u_side_a.monitor = monitor_a;
    u_side_b.monitor = monitor_b;
    env_a = new(u_axi_a, u_apb_a, stack_a, board_a, monitor_a);
    env_b = new(u_axi_b, u_apb_b, stack_b, board_b, monitor_b);
    env_a.apb = lmc_apb_shared::attach(u_apb_a);
    env_b.apb = lmc_apb_shared::attach(u_apb_b);
    test = lmc_dual_test_factory(name);
    if (test == null) begin
      $display("TEST FAILED: unknown test %s", name);
      $fatal(1);
    end
    test.env     = env_a;
    test.sibling = env_b;

    // Give the resets a falling edge before the first clock edge
    #0.1ns;
    rst_n    = 2'b00;
    preset_n = 2'b00;
    $display("test %s starting, seed %0d", name, seed);
    test.run();
    if (error_count == 0 && stack_a.violations() == 0 && stack_b.violations() == 0) begin
      $display("TEST PASSED");
    end else begin
      if (error_count == 0) begin
        first_error = "stack model violations";
      end
      $display("TEST FAILED: %s (%0d scoreboard errors, %0d and %0d stack model violations)", first_error,
               error_count, stack_a.violations(), stack_b.violations());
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

// Gate-level reset from unknown state
`timescale 1ns / 1ps

module tb_reset_x;
  localparam int       CheckCycles   = 3000;
  localparam bit [3:0] RowActivate   = 4'd1;
  localparam bit [3:0] RowModeWrite  = 4'd10;
  localparam bit [11:0] StatusAddress = 12'h008;
  localparam bit [11:0] InitAddress   = 12'h010;

  reg clk      = 1'b0;
  reg pclk     = 1'b0;
  reg rst_n    = 1'b0;
  reg preset_n = 1'b0;

  reg        apb_psel    = 1'b0;
  reg        apb_penable = 1'b0;
  reg        apb_pwrite  = 1'b0;
  reg [11:0] apb_paddr   = 12'h0;
  reg [31:0] apb_pwdata  = 32'h0;
  reg        phy_init_done   = 1'b0;
  reg        phy_train_ack   = 1'b0;
  reg        phy_train_done  = 1'b0;

  wire        axi_awready;
  wire        axi_wready;
  wire [7:0]  axi_bid;
  wire [1:0]  axi_bresp;
  wire        axi_bvalid;
  wire        axi_arready;
  wire [7:0]  axi_rid;
  wire [1:0]  axi_rresp;
  wire        axi_rlast;
  wire        axi_rvalid;
  wire [31:0] apb_prdata;
  wire        apb_pready;
  wire        apb_pslverr;
  wire [1:0]  phy_row_valid;
  wire [7:0]  phy_row_op;
  wire [1:0]  phy_row_all_layers;
  wire [5:0]  phy_row_layer;
  wire [7:0]  phy_row_bank;
  wire [31:0] phy_row_addr;
  wire [15:0] phy_row_mr_addr;
  wire [15:0] phy_row_mr_data;
  wire        phy_col_valid;
  wire        phy_col_write;
  wire        phy_col_auto_pre;
  wire [2:0]  phy_col_layer;
  wire        phy_col_layer_group;
  wire [3:0]  phy_col_bank;
  wire [5:0]  phy_col_addr;
  wire [7:0]  phy_wr_mask;
  wire [3:0]  phy_wr_valid;
  wire        phy_frame_start;
  wire        phy_train_req;
  wire        phy_retrain_ack;
  wire        phy_rate_req;
  wire        phy_rate_half;
  wire        irq;

  always #1.5 clk = ~clk;

  initial begin
    #0.7;
    forever #2.5 pclk = ~pclk;
  end

  lmc_top u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pclk                (pclk),
    .preset_n            (preset_n),
    .axi_awid            ('0),
    .axi_awaddr          ('0),
    .axi_awlen           ('0),
    .axi_awsize          ('0),
    .axi_awburst         ('0),
    .axi_awlock          (1'b0),
    .axi_awcache         ('0),
    .axi_awprot          ('0),
    .axi_awqos           ('0),
    .axi_awvalid         (1'b0),
    .axi_awready         (axi_awready),
    .axi_wdata           ('0),
    .axi_wstrb           ('0),
    .axi_wlast           (1'b0),
    .axi_wvalid          (1'b0),
    .axi_wready          (axi_wready),
    .axi_bid             (axi_bid),
    .axi_bresp           (axi_bresp),
    .axi_bvalid          (axi_bvalid),
    .axi_bready          (1'b1),
    .axi_arid            ('0),
    .axi_araddr          ('0),
    .axi_arlen           ('0),
    .axi_arsize          ('0),
    .axi_arburst         ('0),
    .axi_arlock          (1'b0),
    .axi_arcache         ('0),
    .axi_arprot          ('0),
    .axi_arqos           ('0),
    .axi_arvalid         (1'b0),
    .axi_arready         (axi_arready),
    .axi_rid             (axi_rid),
    .axi_rdata           (),
    .axi_rresp           (axi_rresp),
    .axi_rlast           (axi_rlast),
    .axi_rvalid          (axi_rvalid),
    .axi_rready          (1'b1),
    .apb_psel            (apb_psel),
    .apb_penable         (apb_penable),
    .apb_pwrite          (apb_pwrite),
    .apb_paddr           (apb_paddr),
    .apb_pwdata          (apb_pwdata),
    .apb_prdata          (apb_prdata),
    .apb_pready          (apb_pready),
    .apb_pslverr         (apb_pslverr),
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
    .phy_wr_data         (),
    .phy_wr_check        (),
    .phy_wr_mask         (phy_wr_mask),
    .phy_wr_valid        (phy_wr_valid),
    .phy_rd_data         ('0),
    .phy_rd_check        ('0),
    .phy_rd_valid        ('0),
    .phy_frame_start     (phy_frame_start),
    .phy_init_done       (phy_init_done),
    .phy_train_req       (phy_train_req),
    .phy_train_ack       (phy_train_ack),
    .phy_train_done      (phy_train_done),
    .phy_retrain_req     (1'b0),
    .phy_retrain_ack     (phy_retrain_ack),
    .phy_retrain_done    (1'b0),
    .phy_rate_req        (phy_rate_req),
    .phy_rate_half       (phy_rate_half),
    .phy_rate_ack        (1'b0),
    .phy_temp_rate       (2'b00),
    .irq                 (irq)
  );

  // Control outputs, and the fields that matter while their valid is high
  wire [19:0] control = {axi_awready, axi_wready, axi_bvalid, axi_arready, axi_rvalid,
                         apb_pready, phy_row_valid, phy_col_valid, phy_wr_valid,
                         phy_frame_start, phy_train_req, phy_retrain_ack, phy_rate_req,
                         phy_rate_half, irq};

  function automatic bit qualified_unknown();
    qualified_unknown = 1'b0;
    if (axi_bvalid === 1'b1 && ^{axi_bid, axi_bresp} === 1'bx) qualified_unknown = 1'b1;
    if (axi_rvalid === 1'b1 && ^{axi_rid, axi_rresp, axi_rlast} === 1'bx)
      qualified_unknown = 1'b1;
    if (apb_pready === 1'b1 && ^apb_pslverr === 1'bx) qualified_unknown = 1'b1;
    for (int port = 0; port < 2; port++) begin
      if (phy_row_valid[port] === 1'b1 &&
          ^{phy_row_op[4*port+:4], phy_row_all_layers[port], phy_row_layer[3*port+:3],
            phy_row_bank[4*port+:4]} === 1'bx)
        qualified_unknown = 1'b1;
      if (phy_row_valid[port] === 1'b1 && phy_row_op[4*port+:4] === RowActivate &&
          ^phy_row_addr[16*port+:16] === 1'bx)
        qualified_unknown = 1'b1;
      if (phy_row_valid[port] === 1'b1 && phy_row_op[4*port+:4] === RowModeWrite &&
          ^{phy_row_mr_addr[8*port+:8], phy_row_mr_data[8*port+:8]} === 1'bx)
        qualified_unknown = 1'b1;
    end
    if (phy_col_valid === 1'b1 &&
        ^{phy_col_write, phy_col_auto_pre, phy_col_layer, phy_col_layer_group,
          phy_col_bank, phy_col_addr} === 1'bx)
      qualified_unknown = 1'b1;
    for (int lane = 0; lane < 4; lane++) begin
      if (phy_wr_valid[lane] === 1'b1 && ^phy_wr_mask[2*lane+:2] === 1'bx)
        qualified_unknown = 1'b1;
    end
  endfunction

  int errors    = 0;
  int checked   = 0;
  int row_cmds  = 0;
  int col_cmds  = 0;
  bit checking  = 1'b0;
  string dump_file;

  // Answer a training request after a few cycles
  always @(posedge clk) begin
    phy_train_ack  <= phy_train_req;
    phy_train_done <= phy_train_ack;
  end

  // Run one APB transfer in the pclk domain and count a missing PREADY or an error response
  task automatic apb_transfer(input bit write, input [11:0] address, input [31:0] wdata,
                              output [31:0] rdata);
    @(posedge pclk);
    apb_psel   <= 1'b1;
    apb_pwrite <= write;
    apb_paddr  <= address;
    apb_pwdata <= wdata;
    @(posedge pclk);
    apb_penable <= 1'b1;

    // Sample PREADY half a period before each rising edge to avoid racing the netlist's flops
    for (int wait_cycles = 0; ; wait_cycles++) begin
      @(negedge pclk);
      if (apb_pready === 1'b1) break;
      if (wait_cycles == 100) begin
        $display("gls: APB transfer to 0x%03h got no PREADY", address);
        errors++;
        break;
      end
    end
    rdata = apb_prdata;
    if (apb_pready === 1'b1 && apb_pslverr !== 1'b0) begin
      $display("gls: APB transfer to 0x%03h ended with PSLVERR %b", address, apb_pslverr);
      errors++;
    end
    @(posedge pclk);
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
  endtask

  // Check every control output at each falling edge once reset is released
  always @(negedge clk) begin
    if (checking) begin
      checked++;
      if (^control === 1'bx || qualified_unknown()) begin
        errors++;
        if (errors <= 10)
          $display("gls: unknown control output at %t: control %b, row %b %b, col %b, wr mask %b",
                   $realtime, control, phy_row_op, phy_row_addr, phy_col_addr, phy_wr_mask);
        $fflush();

        // Save every net of the netlist once, at the first unknown output, to trace its source
        if (errors == 1 && $value$plusargs("dump=%s", dump_file)) begin
          $dumpfile(dump_file);
          $dumpvars(0, u_dut);
          $display("gls: netlist values at %t written to %0s", $realtime, dump_file);
          #0.01 $dumpoff;
        end
      end
      if (phy_row_valid[0] === 1'b1) row_cmds++;
      if (phy_row_valid[1] === 1'b1) row_cmds++;
      if (phy_col_valid === 1'b1) col_cmds++;
    end
  end

  initial begin
    logic [31:0] status;
    logic [31:0] unused;
    $timeformat(-9, 1, " ns", 0);
    $display("gls: reset asserted with every register unknown");
    repeat (10) @(posedge clk);
    #0.2;
    rst_n    = 1'b1;
    preset_n = 1'b1;
    checking = 1'b1;
    $display("gls: reset released at %t, checking control outputs", $realtime);

    // Start initialization and let the PHY report ready
    repeat (20) @(posedge clk);
    apb_transfer(1'b1, InitAddress, 32'h1, unused);
    $display("gls: initialization started at %t", $realtime);
    $fflush();
    repeat (50) @(posedge clk);
    phy_init_done = 1'b1;

    // Report progress, flushed so that it shows while the run is long
    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(posedge clk);
      if (cycle % 500 == 0) begin
        $display("gls: %0d cycles after PHY ready, %0d row commands, %0d errors at %t", cycle,
                 row_cmds, errors, $realtime);
        $fflush();
      end
    end

    // Confirm that initialization finished, so that every step of it was checked
    apb_transfer(1'b0, StatusAddress, 32'h0, status);
    checking = 1'b0;
    $display("gls: status 0x%08h after %0d cycles", status, checked);
    if (status[1] !== 1'b1) begin
      $display("gls: initialization did not finish");
      errors++;
    end

    $display("gls: %0d cycles checked, %0d row and %0d column commands seen, %0d errors",
             checked, row_cmds, col_cmds, errors);
    if (errors == 0 && checked > CheckCycles && row_cmds > 0) $display("gls: PASS");
    else $display("gls: FAIL");
    $finish;
  end
endmodule

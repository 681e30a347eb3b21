// One controller and its stack for the two-instance testbench

module lmc_dual_side
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,
  input  logic        pclk,
  input  logic        preset_n,
  lmc_axi_if          axi,
  input  logic        apb_psel,
  input  logic        apb_penable,
  input  logic        apb_pwrite,
  input  logic [11:0] apb_paddr,
  input  logic [31:0] apb_pwdata,
  output logic [31:0] apb_prdata,
  output logic        apb_pready,
  output logic        apb_pslverr,
  output logic        irq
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

  lmc_top u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pclk                (pclk),
    .preset_n            (preset_n),
    .axi_awid            (axi.awid),
    .axi_awaddr          (axi.awaddr),
    .axi_awlen           (axi.awlen),
    .axi_awsize          (axi.awsize),
    .axi_awburst         (axi.awburst),
    .axi_awlock          (axi.awlock),
    .axi_awcache         (axi.awcache),
    .axi_awprot          (axi.awprot),
    .axi_awqos           (axi.awqos),
    .axi_awvalid         (axi.awvalid),
    .axi_awready         (axi.awready),
    .axi_wdata           (axi.wdata),
    .axi_wstrb           (axi.wstrb),
    .axi_wlast           (axi.wlast),
    .axi_wvalid          (axi.wvalid),
    .axi_wready          (axi.wready),
    .axi_bid             (axi.bid),
    .axi_bresp           (axi.bresp),
    .axi_bvalid          (axi.bvalid),
    .axi_bready          (axi.bready),
    .axi_arid            (axi.arid),
    .axi_araddr          (axi.araddr),
    .axi_arlen           (axi.arlen),
    .axi_arsize          (axi.arsize),
    .axi_arburst         (axi.arburst),
    .axi_arlock          (axi.arlock),
    .axi_arcache         (axi.arcache),
    .axi_arprot          (axi.arprot),
    .axi_arqos           (axi.arqos),
    .axi_arvalid         (axi.arvalid),
    .axi_arready         (axi.arready),
    .axi_rid             (axi.rid),
    .axi_rdata           (axi.rdata),
    .axi_rresp           (axi.rresp),
    .axi_rlast           (axi.rlast),
    .axi_rvalid          (axi.rvalid),
    .axi_rready          (axi.rready),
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

  // Record PHY commands for the tests
  lmc_phy_monitor monitor;

  always @(posedge clk) begin
    if (monitor != null && rst_n) begin
      for (int port = 0; port < 2; port++) begin
        if (phy_row_valid[port]) begin
          monitor.row_command(phy_row_op[port], phy_row_all_layers[port], phy_row_layer[port], phy_row_bank[port],
                              phy_row_addr[port]);
        end
      end
      if (phy_col_valid) begin
        monitor.col_command(phy_col_write, phy_col_auto_pre, phy_col_layer, phy_col_bank, phy_col_addr);
      end
      if (phy_frame_start) begin
        monitor.frame_start_cycle = core_cycle;
      end
    end
  end

  // Check the rate against the set the stack model holds active, outside the self-refresh of a switch
  always @(posedge clk) begin
    if (rst_n && monitor != null && monitor.init_refab_cycle >= 0 && core_cycle > monitor.init_refab_cycle &&
        !u_stack.in_self_refresh() && phy_rate_half != u_stack.expected_rate_half()) begin
      report_error($sformatf("%m: phy_rate_half is %0d with timing set %0d active", phy_rate_half,
                             u_stack.active_set()));
    end
  end

endmodule

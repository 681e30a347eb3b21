// Loimaa-MC channel controller

module lmc_top
  import lmc_pkg::*;
#(
  parameter int unsigned LAYERS_MAX      = LMC_LAYERS_MAX,
  parameter int unsigned BANKS_PER_LAYER = LMC_BANKS_PER_LAYER,
  parameter int unsigned RD_ENTRIES      = LMC_RD_ENTRIES,
  parameter int unsigned WR_ENTRIES      = LMC_WR_ENTRIES,
  parameter int unsigned SPARE_ENTRIES   = LMC_SPARE_ENTRIES
) (
  // Core clock and reset
  input  logic                                         clk,
  input  logic                                         rst_n,

  // APB clock and reset
  input  logic                                         pclk,
  input  logic                                         preset_n,

  // AXI4 write address
  input  logic [LMC_AXI_ID_WIDTH-1:0]                  axi_awid,
  input  logic [LMC_AXI_ADDR_WIDTH-1:0]                axi_awaddr,
  input  logic [7:0]                                   axi_awlen,
  input  logic [2:0]                                   axi_awsize,
  input  logic [1:0]                                   axi_awburst,
  input  logic                                         axi_awlock,
  input  logic [3:0]                                   axi_awcache,
  input  logic [2:0]                                   axi_awprot,
  input  logic [3:0]                                   axi_awqos,
  input  logic                                         axi_awvalid,
  output logic                                         axi_awready,

  // AXI4 write data
  input  logic [LMC_AXI_DATA_WIDTH-1:0]                axi_wdata,
  input  logic [LMC_AXI_STRB_WIDTH-1:0]                axi_wstrb,
  input  logic                                         axi_wlast,
  input  logic                                         axi_wvalid,
  output logic                                         axi_wready,

  // AXI4 write response
  output logic [LMC_AXI_ID_WIDTH-1:0]                  axi_bid,
  output logic [1:0]                                   axi_bresp,
  output logic                                         axi_bvalid,
  input  logic                                         axi_bready,

  // AXI4 read address
  input  logic [LMC_AXI_ID_WIDTH-1:0]                  axi_arid,
  input  logic [LMC_AXI_ADDR_WIDTH-1:0]                axi_araddr,
  input  logic [7:0]                                   axi_arlen,
  input  logic [2:0]                                   axi_arsize,
  input  logic [1:0]                                   axi_arburst,
  input  logic                                         axi_arlock,
  input  logic [3:0]                                   axi_arcache,
  input  logic [2:0]                                   axi_arprot,
  input  logic [3:0]                                   axi_arqos,
  input  logic                                         axi_arvalid,
  output logic                                         axi_arready,

  // AXI4 read data
  output logic [LMC_AXI_ID_WIDTH-1:0]                  axi_rid,
  output logic [LMC_AXI_DATA_WIDTH-1:0]                axi_rdata,
  output logic [1:0]                                   axi_rresp,
  output logic                                         axi_rlast,
  output logic                                         axi_rvalid,
  input  logic                                         axi_rready,

  // APB slave
  input  logic                                         apb_psel,
  input  logic                                         apb_penable,
  input  logic                                         apb_pwrite,
  input  logic [11:0]                                  apb_paddr,
  input  logic [31:0]                                  apb_pwdata,
  output logic [31:0]                                  apb_prdata,
  output logic                                         apb_pready,
  output logic                                         apb_pslverr,

  // PHY row-command slots
  output logic [1:0]                                   phy_row_valid,
  output logic [1:0][3:0]                              phy_row_op,
  output logic [1:0]                                   phy_row_all_layers,
  output logic [1:0][LMC_LAYER_W-1:0]                  phy_row_layer,
  output logic [1:0][LMC_BANK_W-1:0]                   phy_row_bank,
  output logic [1:0][LMC_ROW_W-1:0]                    phy_row_addr,
  output logic [1:0][7:0]                              phy_row_mr_addr,
  output logic [1:0][7:0]                              phy_row_mr_data,

  // PHY column-command slot
  output logic                                         phy_col_valid,
  output logic                                         phy_col_write,
  output logic                                         phy_col_auto_pre,
  output logic [LMC_LAYER_W-1:0]                       phy_col_layer,
  output logic                                         phy_col_layer_group,
  output logic [LMC_BANK_W-1:0]                        phy_col_bank,
  output logic [LMC_COL_W-1:0]                         phy_col_addr,

  // PHY write data lanes
  output logic [LMC_LANES-1:0][LMC_BEAT_BITS-1:0]      phy_wr_data,
  output logic [LMC_LANES-1:0][LMC_BEAT_CHECK-1:0]     phy_wr_check,
  output logic [LMC_LANES-1:0][LMC_BEAT_WORDS-1:0]     phy_wr_mask,
  output logic [LMC_LANES-1:0]                         phy_wr_valid,

  // PHY read data lanes
  input  logic [LMC_LANES-1:0][LMC_BEAT_BITS-1:0]      phy_rd_data,
  input  logic [LMC_LANES-1:0][LMC_BEAT_CHECK-1:0]     phy_rd_check,
  input  logic [LMC_LANES-1:0]                         phy_rd_valid,

  // Slot frame marker
  output logic                                         phy_frame_start,

  // PHY initialization and training
  input  logic                                         phy_init_done,
  output logic                                         phy_train_req,
  input  logic                                         phy_train_ack,
  input  logic                                         phy_train_done,
  input  logic                                         phy_retrain_req,
  output logic                                         phy_retrain_ack,
  input  logic                                         phy_retrain_done,

  // PHY rate change
  output logic                                         phy_rate_req,
  output logic                                         phy_rate_half,
  input  logic                                         phy_rate_ack,

  // Temperature refresh rate
  input  logic [1:0]                                   phy_temp_rate,

  // Interrupt
  output logic                                         irq
);

  // Reset synchronizers
  logic core_rst_n;
  logic apb_rst_n;

  lmc_sync #(
    .WIDTH(1)
  ) u_core_rst_sync (
    .clk    (clk),
    .rst_n  (rst_n),
    .d      (1'b1),
    .q      (core_rst_n)
  );

  lmc_sync #(
    .WIDTH(1)
  ) u_apb_rst_sync (
    .clk    (pclk),
    .rst_n  (preset_n),
    .d      (1'b1),
    .q      (apb_rst_n)
  );

  // Configuration and register traffic
  lmc_cfg_t          regs_all_cfg;
  logic              cdc_regs_req;
  logic              cdc_regs_write;
  logic [11:0]       cdc_regs_addr;
  logic [31:0]       cdc_regs_wdata;
  logic              regs_cdc_ack;
  logic [31:0]       regs_cdc_rdata;
  logic              regs_cdc_error;
  lmc_commit_req_t   regs_seq_commit;
  logic              seq_regs_commit_apply;
  logic              seq_regs_busy;
  lmc_spare_wr_t     regs_map_spare_wr;
  logic [LMC_SPARE_IDX_W-1:0] regs_map_spare_raddr;
  lmc_spare_ent_t    map_regs_spare_rdata;
  lmc_spare_wr_t     regs_seq_spare_start;
  logic              regs_init_start;

  // Host port to request pipeline
  lmc_host_rd_t      host_map_rd;
  logic              host_map_rd_valid;
  logic              map_host_rd_ready;
  lmc_host_wr_t      host_map_wr;
  logic              host_map_wr_valid;
  logic              map_host_wr_ready;
  logic              host_pwr_wake;
  logic              host_pwr_idle;
  logic              host_seq_idle;
  logic [1:0]        host_regs_decerr;
  logic              init_host_open;
  logic              seq_host_hold;

  // Internal requests into the request pipeline
  lmc_int_req_t      scrub_map_req;
  logic              scrub_map_valid;
  logic              map_scrub_ready;
  lmc_int_req_t      seq_map_copy_req;
  logic              seq_map_copy_valid;
  logic              map_seq_copy_ready;
  lmc_copy_window_t  seq_map_copy_window;
  lmc_spare_wr_t     seq_map_spare_wr;
  logic              map_seq_copy_restart;
  logic [LMC_COL_W-1:0] map_seq_restart_col;
  logic              map_seq_idle;
  logic              map_pwr_idle;

  // Request pipeline to queues
  lmc_req_t          map_queue_req;
  logic              map_queue_valid;
  logic              queue_map_rd_ready;
  logic              queue_map_wr_ready;

  // Queue responses
  logic              queue_host_wr_ack;
  lmc_rd_fwd_t       queue_all_fwd;
  logic              host_queue_fwd_ready;
  logic              queue_seq_empty;
  lmc_err_event_t    queue_regs_err;
  logic [6:0]        queue_regs_rd_count;
  logic [6:0]        queue_regs_wr_count;

  // Queue to scheduler
  lmc_sched_ent_t [RD_ENTRIES-1:0]                   queue_sched_rd_ent;
  lmc_sched_ent_t [WR_ENTRIES-1:0]                   queue_sched_wr_ent;
  logic [RD_ENTRIES-1:0]                             queue_sched_rd_due;
  logic [WR_ENTRIES-1:0]                             queue_sched_wr_due;
  logic [RD_ENTRIES-1:0][RD_ENTRIES-1:0]             queue_sched_rd_older;
  logic [WR_ENTRIES-1:0][WR_ENTRIES-1:0]             queue_sched_wr_older;
  logic [RD_ENTRIES-1:0][RD_ENTRIES-1:0]             queue_sched_rd_same;
  logic [WR_ENTRIES-1:0][WR_ENTRIES-1:0]             queue_sched_wr_same;
  logic [RD_ENTRIES-1:0][WR_ENTRIES-1:0]             queue_sched_rw_same;
  logic [6:0]                                        queue_sched_wr_count;
  lmc_pick_t                                         sched_queue_pick;
  logic [WR_ENTRIES-1:0]                             sched_queue_wr_closed;
  logic [6:0]                                        queue_sched_rd_count;
  logic [$clog2(RD_ENTRIES)-1:0]                     queue_sched_rd_free;

  // Issued commands
  lmc_cmd_issue_t    sched_all_cmd;
  logic              sched_all_quiesced;
  logic              sched_pwr_idle;

  // Maintenance command ports
  lmc_row_cmd_t      pwr_sched_cmd;
  logic              pwr_sched_yield;
  logic              sched_pwr_ready;
  lmc_row_cmd_t      seq_sched_cmd;
  logic              sched_seq_ready;
  lmc_row_cmd_t      init_sched_cmd;
  logic              sched_init_ready;
  logic              seq_sched_quiesce;
  logic              init_sched_quiesce;
  logic              pwr_sched_quiesce;
  logic              pwr_all_active;
  logic              pwr_init_debt_clear;
  logic              init_pwr_training;
  logic              init_seq_training;
  logic              seq_init_switch;
  logic              phy_seq_rate_ack;

  // Refresh requests
  lmc_ref_req_t [LMC_LAYERS_MAX-1:0] ref_sched_req;

  // Bank readiness
  logic [LMC_BANKS_MAX-1:0]                  bank_sched_act_ok;
  logic [LMC_BANKS_MAX-1:0]                  bank_sched_pre_ok;
  logic [LMC_BANKS_MAX-1:0]                  bank_sched_rd_ok;
  logic [LMC_BANKS_MAX-1:0]                  bank_sched_wr_ok;
  logic [LMC_BANKS_MAX-1:0]                  bank_sched_refpb_ok;
  logic [LMC_LAYERS_MAX-1:0]                 bank_sched_refab_ok;
  logic [15:0]                               bank_sched_chan_ok;
  logic [LMC_BANKS_MAX-1:0]                  bank_all_open;
  logic [LMC_BANKS_MAX-1:0][LMC_ROW_W-1:0]   bank_all_open_row;
  logic                                      bank_all_closed;
  logic                                      bank_pwr_powerdown;
  logic                                      bank_pwr_selfrefresh;

  // Slot engine
  logic [LMC_LAYERS_MAX-1:0]                 slot_sched_rd_ok;
  logic [LMC_LAYERS_MAX-1:0]                 slot_sched_wr_ok;
  lmc_wr_line_t                              queue_slot_wline;
  logic                                      queue_slot_rtag_valid;
  lmc_ret_tag_t                              queue_slot_rtag;
  lmc_beat_t [LMC_LANES-1:0]                 slot_phy_wr_beat;
  lmc_beat_t [LMC_LANES-1:0]                 phy_slot_rd_beat;
  logic                                      slot_phy_frame_start;
  lmc_rd_cpl_t                               slot_all_cpl;
  lmc_rd_cpl_t                               slot_host_early_cpl;
  logic                                      slot_host_early_next_valid;
  lmc_ret_tag_t                              slot_host_early_next_tag;
  lmc_dram_addr_t                            slot_scrub_addr;
  lmc_err_event_t                            slot_regs_err;
  logic [LMC_LAYERS_MAX-1:0][2:0]            slot_regs_data_slots;
  logic [2:0]                                slot_regs_total_slots;

  // Refresh, power and scrub status
  logic                                      seq_pwr_block;
  logic                                      init_all_done;
  logic [LMC_LAYERS_MAX-1:0][4:0]            pwr_regs_debt;
  logic [1:0]                                pwr_regs_state;
  lmc_err_event_t                            scrub_regs_err;
  logic                                      scrub_seq_idle;
  logic [3:0]                                init_regs_state;
  logic                                      seq_regs_spare_done;

  // Registered PHY status
  logic [1:0]                                phy_pwr_temp_rate;

  // Register block and APB crossing
  lmc_apb_cdc u_apb_cdc (
    .pclk            (pclk),
    .preset_n        (apb_rst_n),
    .clk             (clk),
    .rst_n           (core_rst_n),
    .apb_psel        (apb_psel),
    .apb_penable     (apb_penable),
    .apb_pwrite      (apb_pwrite),
    .apb_paddr       (apb_paddr),
    .apb_pwdata      (apb_pwdata),
    .apb_prdata      (apb_prdata),
    .apb_pready      (apb_pready),
    .apb_pslverr     (apb_pslverr),
    .cdc_regs_req    (cdc_regs_req),
    .cdc_regs_write  (cdc_regs_write),
    .cdc_regs_addr   (cdc_regs_addr),
    .cdc_regs_wdata  (cdc_regs_wdata),
    .regs_cdc_ack    (regs_cdc_ack),
    .regs_cdc_rdata  (regs_cdc_rdata),
    .regs_cdc_error  (regs_cdc_error)
  );

  lmc_regs #(
    .LAYERS_MAX      (LAYERS_MAX),
    .BANKS_PER_LAYER (BANKS_PER_LAYER),
    .RD_ENTRIES      (RD_ENTRIES),
    .WR_ENTRIES      (WR_ENTRIES),
    .SPARE_ENTRIES   (SPARE_ENTRIES)
  ) u_regs (
    .clk                   (clk),
    .rst_n                 (core_rst_n),
    .cdc_regs_req          (cdc_regs_req),
    .cdc_regs_write        (cdc_regs_write),
    .cdc_regs_addr         (cdc_regs_addr),
    .cdc_regs_wdata        (cdc_regs_wdata),
    .regs_cdc_ack          (regs_cdc_ack),
    .regs_cdc_rdata        (regs_cdc_rdata),
    .regs_cdc_error        (regs_cdc_error),
    .regs_all_cfg          (regs_all_cfg),
    .regs_seq_commit       (regs_seq_commit),
    .seq_regs_commit_apply (seq_regs_commit_apply),
    .seq_regs_busy         (seq_regs_busy),
    .seq_regs_spare_done   (seq_regs_spare_done),
    .regs_seq_spare_start  (regs_seq_spare_start),
    .regs_map_spare_wr     (regs_map_spare_wr),
    .regs_map_spare_raddr  (regs_map_spare_raddr),
    .map_regs_spare_rdata  (map_regs_spare_rdata),
    .regs_init_start       (regs_init_start),
    .init_regs_state       (init_regs_state),
    .init_all_done         (init_all_done),
    .queue_regs_rd_count   (queue_regs_rd_count),
    .queue_regs_wr_count   (queue_regs_wr_count),
    .slot_regs_data_slots  (slot_regs_data_slots),
    .slot_regs_total_slots (slot_regs_total_slots),
    .pwr_regs_debt         (pwr_regs_debt),
    .pwr_regs_state        (pwr_regs_state),
    .host_regs_decerr      (host_regs_decerr),
    .slot_regs_err         (slot_regs_err),
    .queue_regs_err        (queue_regs_err),
    .scrub_regs_err        (scrub_regs_err),
    .irq                   (irq)
  );

  // Host port
  lmc_axi_host u_axi_host (
    .clk                        (clk),
    .rst_n                      (core_rst_n),
    .cfg                        (regs_all_cfg),
    .axi_awid                   (axi_awid),
    .axi_awaddr                 (axi_awaddr),
    .axi_awlen                  (axi_awlen),
    .axi_awsize                 (axi_awsize),
    .axi_awburst                (axi_awburst),
    .axi_awlock                 (axi_awlock),
    .axi_awcache                (axi_awcache),
    .axi_awprot                 (axi_awprot),
    .axi_awqos                  (axi_awqos),
    .axi_awvalid                (axi_awvalid),
    .axi_awready                (axi_awready),
    .axi_wdata                  (axi_wdata),
    .axi_wstrb                  (axi_wstrb),
    .axi_wlast                  (axi_wlast),
    .axi_wvalid                 (axi_wvalid),
    .axi_wready                 (axi_wready),
    .axi_bid                    (axi_bid),
    .axi_bresp                  (axi_bresp),
    .axi_bvalid                 (axi_bvalid),
    .axi_bready                 (axi_bready),
    .axi_arid                   (axi_arid),
    .axi_araddr                 (axi_araddr),
    .axi_arlen                  (axi_arlen),
    .axi_arsize                 (axi_arsize),
    .axi_arburst                (axi_arburst),
    .axi_arlock                 (axi_arlock),
    .axi_arcache                (axi_arcache),
    .axi_arprot                 (axi_arprot),
    .axi_arqos                  (axi_arqos),
    .axi_arvalid                (axi_arvalid),
    .axi_arready                (axi_arready),
    .axi_rid                    (axi_rid),
    .axi_rdata                  (axi_rdata),
    .axi_rresp                  (axi_rresp),
    .axi_rlast                  (axi_rlast),
    .axi_rvalid                 (axi_rvalid),
    .axi_rready                 (axi_rready),
    .init_host_open             (init_host_open),
    .seq_host_hold              (seq_host_hold),
    .host_map_rd                (host_map_rd),
    .host_map_rd_valid          (host_map_rd_valid),
    .map_host_rd_ready          (map_host_rd_ready),
    .host_map_wr                (host_map_wr),
    .host_map_wr_valid          (host_map_wr_valid),
    .map_host_wr_ready          (map_host_wr_ready),
    .queue_host_wr_ack          (queue_host_wr_ack),
    .queue_all_fwd              (queue_all_fwd),
    .host_queue_fwd_ready       (host_queue_fwd_ready),
    .slot_all_cpl               (slot_all_cpl),
    .slot_host_early_cpl        (slot_host_early_cpl),
    .slot_host_early_next_valid (slot_host_early_next_valid),
    .slot_host_early_next_tag   (slot_host_early_next_tag),
    .host_pwr_wake              (host_pwr_wake),
    .host_pwr_idle              (host_pwr_idle),
    .host_seq_idle              (host_seq_idle),
    .host_regs_decerr           (host_regs_decerr)
  );

  // Address map and sparing lookup
  lmc_addr_map #(
    .SPARE_ENTRIES (SPARE_ENTRIES)
  ) u_addr_map (
    .clk                  (clk),
    .rst_n                (core_rst_n),
    .cfg                  (regs_all_cfg),
    .host_map_rd          (host_map_rd),
    .host_map_rd_valid    (host_map_rd_valid),
    .map_host_rd_ready    (map_host_rd_ready),
    .host_map_wr          (host_map_wr),
    .host_map_wr_valid    (host_map_wr_valid),
    .map_host_wr_ready    (map_host_wr_ready),
    .scrub_map_req        (scrub_map_req),
    .scrub_map_valid      (scrub_map_valid),
    .map_scrub_ready      (map_scrub_ready),
    .seq_map_copy_req     (seq_map_copy_req),
    .seq_map_copy_valid   (seq_map_copy_valid),
    .map_seq_copy_ready   (map_seq_copy_ready),
    .seq_map_copy_window  (seq_map_copy_window),
    .seq_map_spare_wr     (seq_map_spare_wr),
    .regs_map_spare_wr    (regs_map_spare_wr),
    .regs_map_spare_raddr (regs_map_spare_raddr),
    .map_regs_spare_rdata (map_regs_spare_rdata),
    .map_seq_copy_restart (map_seq_copy_restart),
    .map_seq_restart_col  (map_seq_restart_col),
    .map_queue_req        (map_queue_req),
    .map_queue_valid      (map_queue_valid),
    .queue_map_rd_ready   (queue_map_rd_ready),
    .queue_map_wr_ready   (queue_map_wr_ready),
    .map_seq_idle         (map_seq_idle),
    .map_pwr_idle         (map_pwr_idle)
  );

  // Command queues and write data buffer
  lmc_cmd_queue #(
    .RD_ENTRIES (RD_ENTRIES),
    .WR_ENTRIES (WR_ENTRIES)
  ) u_cmd_queue (
    .clk                   (clk),
    .rst_n                 (core_rst_n),
    .cfg                   (regs_all_cfg),
    .map_queue_req         (map_queue_req),
    .map_queue_valid       (map_queue_valid),
    .queue_map_rd_ready    (queue_map_rd_ready),
    .queue_map_wr_ready    (queue_map_wr_ready),
    .queue_host_wr_ack     (queue_host_wr_ack),
    .queue_all_fwd         (queue_all_fwd),
    .host_queue_fwd_ready  (host_queue_fwd_ready),
    .queue_sched_rd_ent    (queue_sched_rd_ent),
    .queue_sched_wr_ent    (queue_sched_wr_ent),
    .queue_sched_rd_due    (queue_sched_rd_due),
    .queue_sched_wr_due    (queue_sched_wr_due),
    .queue_sched_rd_older  (queue_sched_rd_older),
    .queue_sched_wr_older  (queue_sched_wr_older),
    .queue_sched_rd_same   (queue_sched_rd_same),
    .queue_sched_wr_same   (queue_sched_wr_same),
    .queue_sched_rw_same   (queue_sched_rw_same),
    .queue_sched_rd_count  (queue_sched_rd_count),
    .queue_sched_wr_count  (queue_sched_wr_count),
    .queue_sched_rd_free   (queue_sched_rd_free),
    .sched_queue_wr_closed (sched_queue_wr_closed),
    .sched_queue_pick      (sched_queue_pick),
    .sched_all_cmd         (sched_all_cmd),
    .bank_all_open         (bank_all_open),
    .bank_all_open_row     (bank_all_open_row),
    .queue_slot_wline      (queue_slot_wline),
    .queue_slot_rtag_valid (queue_slot_rtag_valid),
    .queue_slot_rtag       (queue_slot_rtag),
    .slot_all_cpl          (slot_all_cpl),
    .queue_seq_empty       (queue_seq_empty),
    .queue_regs_err        (queue_regs_err),
    .queue_regs_rd_count   (queue_regs_rd_count),
    .queue_regs_wr_count   (queue_regs_wr_count)
  );

  // Scheduler
  lmc_scheduler #(
    .RD_ENTRIES (RD_ENTRIES),
    .WR_ENTRIES (WR_ENTRIES)
  ) u_scheduler (
    .clk                  (clk),
    .rst_n                (core_rst_n),
    .cfg                  (regs_all_cfg),
    .queue_sched_rd_ent   (queue_sched_rd_ent),
    .queue_sched_wr_ent   (queue_sched_wr_ent),
    .queue_sched_rd_due   (queue_sched_rd_due),
    .queue_sched_wr_due   (queue_sched_wr_due),
    .queue_sched_rd_older (queue_sched_rd_older),
    .queue_sched_wr_older (queue_sched_wr_older),
    .queue_sched_rd_same  (queue_sched_rd_same),
    .queue_sched_wr_same  (queue_sched_wr_same),
    .queue_sched_rw_same  (queue_sched_rw_same),
    .queue_sched_rd_count (queue_sched_rd_count),
    .queue_sched_wr_count (queue_sched_wr_count),
    .queue_sched_rd_free  (queue_sched_rd_free),
    .map_queue_req        (map_queue_req),
    .map_queue_valid      (map_queue_valid),
    .queue_map_rd_ready   (queue_map_rd_ready),
    .sched_queue_pick     (sched_queue_pick),
    .sched_queue_wr_closed(sched_queue_wr_closed),
    .bank_sched_act_ok    (bank_sched_act_ok),
    .bank_sched_pre_ok    (bank_sched_pre_ok),
    .bank_sched_rd_ok     (bank_sched_rd_ok),
    .bank_sched_wr_ok     (bank_sched_wr_ok),
    .bank_sched_refpb_ok  (bank_sched_refpb_ok),
    .bank_sched_refab_ok  (bank_sched_refab_ok),
    .bank_sched_chan_ok   (bank_sched_chan_ok),
    .bank_all_open        (bank_all_open),
    .bank_all_open_row    (bank_all_open_row),
    .bank_all_closed      (bank_all_closed),
    .slot_sched_rd_ok     (slot_sched_rd_ok),
    .slot_sched_wr_ok     (slot_sched_wr_ok),
    .ref_sched_req        (ref_sched_req),
    .pwr_sched_cmd        (pwr_sched_cmd),
    .pwr_sched_yield      (pwr_sched_yield),
    .sched_pwr_ready      (sched_pwr_ready),
    .bank_sched_powerdown (bank_pwr_powerdown),
    .host_sched_wake      (host_pwr_wake),
    .seq_sched_cmd        (seq_sched_cmd),
    .sched_seq_ready      (sched_seq_ready),
    .init_sched_cmd       (init_sched_cmd),
    .sched_init_ready     (sched_init_ready),
    .seq_sched_quiesce    (seq_sched_quiesce),
    .init_sched_quiesce   (init_sched_quiesce),
    .pwr_sched_quiesce    (pwr_sched_quiesce),
    .sched_all_quiesced    (sched_all_quiesced),
    .sched_pwr_idle       (sched_pwr_idle),
    .sched_all_cmd        (sched_all_cmd)
  );

  // Bank and timing engine
  lmc_bank_timing #(
    .LAYERS_MAX      (LAYERS_MAX),
    .BANKS_PER_LAYER (BANKS_PER_LAYER)
  ) u_bank_timing (
    .clk                  (clk),
    .rst_n                (core_rst_n),
    .cfg                  (regs_all_cfg),
    .sched_all_cmd        (sched_all_cmd),
    .bank_sched_act_ok    (bank_sched_act_ok),
    .bank_sched_pre_ok    (bank_sched_pre_ok),
    .bank_sched_rd_ok     (bank_sched_rd_ok),
    .bank_sched_wr_ok     (bank_sched_wr_ok),
    .bank_sched_refpb_ok  (bank_sched_refpb_ok),
    .bank_sched_refab_ok  (bank_sched_refab_ok),
    .bank_sched_chan_ok   (bank_sched_chan_ok),
    .bank_all_open        (bank_all_open),
    .bank_all_open_row    (bank_all_open_row),
    .bank_all_closed      (bank_all_closed),
    .bank_pwr_powerdown   (bank_pwr_powerdown),
    .bank_pwr_selfrefresh (bank_pwr_selfrefresh)
  );

  // Data-slot engine
  lmc_slot_engine u_slot_engine (
    .clk                        (clk),
    .rst_n                      (core_rst_n),
    .cfg                        (regs_all_cfg),
    .regs_init_start            (regs_init_start),
    .sched_all_cmd              (sched_all_cmd),
    .bank_all_open_row          (bank_all_open_row),
    .slot_sched_rd_ok           (slot_sched_rd_ok),
    .slot_sched_wr_ok           (slot_sched_wr_ok),
    .queue_slot_wline           (queue_slot_wline),
    .queue_slot_rtag_valid      (queue_slot_rtag_valid),
    .queue_slot_rtag            (queue_slot_rtag),
    .slot_phy_wr_beat           (slot_phy_wr_beat),
    .phy_slot_rd_beat           (phy_slot_rd_beat),
    .slot_phy_frame_start       (slot_phy_frame_start),
    .slot_all_cpl               (slot_all_cpl),
    .slot_host_early_cpl        (slot_host_early_cpl),
    .slot_host_early_next_valid (slot_host_early_next_valid),
    .slot_host_early_next_tag   (slot_host_early_next_tag),
    .slot_scrub_addr            (slot_scrub_addr),
    .slot_regs_err              (slot_regs_err),
    .slot_regs_data_slots       (slot_regs_data_slots),
    .slot_regs_total_slots      (slot_regs_total_slots)
  );

  // Refresh and power states
  lmc_refresh_power #(
    .LAYERS_MAX      (LAYERS_MAX),
    .BANKS_PER_LAYER (BANKS_PER_LAYER)
  ) u_refresh_power (
    .clk                  (clk),
    .rst_n                (core_rst_n),
    .cfg                  (regs_all_cfg),
    .init_all_done        (init_all_done),
    .phy_pwr_temp_rate    (phy_pwr_temp_rate),
    .host_pwr_wake        (host_pwr_wake),
    .host_pwr_idle        (host_pwr_idle),
    .map_pwr_idle         (map_pwr_idle),
    .sched_pwr_idle       (sched_pwr_idle),
    .sched_all_cmd        (sched_all_cmd),
    .bank_pwr_powerdown   (bank_pwr_powerdown),
    .bank_pwr_selfrefresh (bank_pwr_selfrefresh),
    .seq_pwr_block        (seq_pwr_block),
    .seq_sched_quiesce    (seq_sched_quiesce),
    .init_sched_quiesce   (init_sched_quiesce),
    .init_pwr_training    (init_pwr_training),
    .pwr_init_debt_clear  (pwr_init_debt_clear),
    .ref_sched_req        (ref_sched_req),
    .pwr_sched_cmd        (pwr_sched_cmd),
    .sched_pwr_ready      (sched_pwr_ready),
    .pwr_sched_quiesce    (pwr_sched_quiesce),
    .pwr_sched_yield      (pwr_sched_yield),
    .pwr_all_active       (pwr_all_active),
    .pwr_regs_debt        (pwr_regs_debt),
    .pwr_regs_state       (pwr_regs_state)
  );

  // Patrol scrub
  lmc_scrub u_scrub (
    .clk             (clk),
    .rst_n           (core_rst_n),
    .cfg             (regs_all_cfg),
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

  // Reconfiguration sequencer
  lmc_reconfig_seq u_reconfig_seq (
    .clk                   (clk),
    .rst_n                 (core_rst_n),
    .cfg                   (regs_all_cfg),
    .regs_seq_commit       (regs_seq_commit),
    .seq_regs_commit_apply (seq_regs_commit_apply),
    .seq_regs_busy         (seq_regs_busy),
    .regs_seq_spare_start  (regs_seq_spare_start),
    .seq_regs_spare_done   (seq_regs_spare_done),
    .init_all_done         (init_all_done),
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

  // PHY boundary and initialization
  lmc_phy_if u_phy_if (
    .clk                  (clk),
    .rst_n                (core_rst_n),
    .cfg                  (regs_all_cfg),
    .regs_init_start      (regs_init_start),
    .init_regs_state      (init_regs_state),
    .init_all_done        (init_all_done),
    .init_host_open       (init_host_open),
    .init_sched_cmd       (init_sched_cmd),
    .sched_init_ready     (sched_init_ready),
    .init_sched_quiesce   (init_sched_quiesce),
    .sched_all_quiesced    (sched_all_quiesced),
    .pwr_init_debt_clear  (pwr_init_debt_clear),
    .init_pwr_training    (init_pwr_training),
    .bank_pwr_powerdown   (bank_pwr_powerdown),
    .bank_pwr_selfrefresh (bank_pwr_selfrefresh),
    .pwr_all_active       (pwr_all_active),
    .bank_init_quiet      (bank_sched_chan_ok[LMC_ROW_PDE]),
    .seq_init_switch      (seq_init_switch),
    .init_seq_training    (init_seq_training),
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

endmodule

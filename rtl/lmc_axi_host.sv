// AXI4 host port

module lmc_axi_host
  import lmc_pkg::*;
(
  input logic                           clk,
  input logic                           rst_n,
  // Only the capacity and the QoS threshold are read
  /* verilator lint_off UNUSEDSIGNAL */
  input lmc_cfg_t                       cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [LMC_AXI_ID_WIDTH-1:0]    axi_awid,
  input logic [LMC_AXI_ADDR_WIDTH-1:0]  axi_awaddr,
  input logic [7:0]                     axi_awlen,
  input logic [2:0]                     axi_awsize,
  input logic [1:0]                     axi_awburst,
  // Exclusive, cache and protection attributes are ignored, so exclusive accesses get OKAY
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                           axi_awlock,
  input logic [3:0]                     axi_awcache,
  input logic [2:0]                     axi_awprot,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [3:0]                     axi_awqos,
  input logic                           axi_awvalid,
  output logic                          axi_awready,
  input logic [LMC_AXI_DATA_WIDTH-1:0]  axi_wdata,
  input logic [LMC_AXI_STRB_WIDTH-1:0]  axi_wstrb,
  // The beat count comes from AWLEN, and the checker compares WLAST with it
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                           axi_wlast,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                           axi_wvalid,
  output logic                          axi_wready,
  output logic [LMC_AXI_ID_WIDTH-1:0]   axi_bid,
  output logic [1:0]                    axi_bresp,
  output logic                          axi_bvalid,
  input logic                           axi_bready,
  input logic [LMC_AXI_ID_WIDTH-1:0]    axi_arid,
  input logic [LMC_AXI_ADDR_WIDTH-1:0]  axi_araddr,
  input logic [7:0]                     axi_arlen,
  input logic [2:0]                     axi_arsize,
  input logic [1:0]                     axi_arburst,
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                           axi_arlock,
  input logic [3:0]                     axi_arcache,
  input logic [2:0]                     axi_arprot,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [3:0]                     axi_arqos,
  input logic                           axi_arvalid,
  output logic                          axi_arready,
  output logic [LMC_AXI_ID_WIDTH-1:0]   axi_rid,
  output logic [LMC_AXI_DATA_WIDTH-1:0] axi_rdata,
  output logic [1:0]                    axi_rresp,
  output logic                          axi_rlast,
  output logic                          axi_rvalid,
  input logic                           axi_rready,
  input logic                           init_host_open,
  input logic                           seq_host_hold,
  output lmc_host_rd_t                  host_map_rd,
  output logic                          host_map_rd_valid,
  input logic                           map_host_rd_ready,
  output lmc_host_wr_t                  host_map_wr,
  output logic                          host_map_wr_valid,
  input logic                           map_host_wr_ready,
  input logic                           queue_host_wr_ack,
  input lmc_rd_fwd_t                    queue_all_fwd,
  output logic                          host_queue_fwd_ready,
  input lmc_rd_cpl_t                    slot_all_cpl,
  input lmc_rd_cpl_t                    slot_host_early_cpl,
  input logic                           slot_host_early_next_valid,
  input lmc_ret_tag_t                   slot_host_early_next_tag,
  output logic                          host_pwr_wake,
  output logic                          host_pwr_idle,
  output logic                          host_seq_idle,
  output logic [1:0]                    host_regs_decerr
);

  // Open after initialization, and stop new bursts under hold
  logic accept_enable;

  assign accept_enable = init_host_open && !seq_host_hold;

  // Wake the stack on any address request
  assign host_pwr_wake = axi_arvalid || axi_awvalid;

  // Split read bursts
  logic                        tags_split_available;
  logic [LMC_TAG_IDX_W-1:0]    tags_split_tag;
  logic                        split_tags_alloc;
  logic [LMC_AXI_ID_WIDTH-1:0] split_tags_id;
  logic [7:0]                  split_tags_last_beat;
  logic                        split_tags_burst_end;
  logic                        split_tags_decerr;
  logic                        split_decerr_event;
  logic                        split_burst_valid;

  lmc_host_read_split u_read_split (
    .clk                  (clk),
    .rst_n                (rst_n),
    .capacity_log2        (cfg.map.capacity_log2),
    .qos_threshold        (cfg.sched.qos_threshold),
    .accept_enable        (accept_enable),
    .axi_arid             (axi_arid),
    .axi_araddr           (axi_araddr),
    .axi_arlen            (axi_arlen),
    .axi_arsize           (axi_arsize),
    .axi_arburst          (axi_arburst),
    .axi_arqos            (axi_arqos),
    .axi_arvalid          (axi_arvalid),
    .axi_arready          (axi_arready),
    .host_map_rd          (host_map_rd),
    .host_map_rd_valid    (host_map_rd_valid),
    .map_host_rd_ready    (map_host_rd_ready),
    .tags_split_available (tags_split_available),
    .tags_split_tag       (tags_split_tag),
    .split_tags_alloc     (split_tags_alloc),
    .split_tags_id        (split_tags_id),
    .split_tags_last_beat (split_tags_last_beat),
    .split_tags_burst_end (split_tags_burst_end),
    .split_tags_decerr    (split_tags_decerr),
    .split_decerr_event   (split_decerr_event),
    .split_burst_valid    (split_burst_valid)
  );

  // Track read tags in per-ID order
  logic                        data_tags_complete;
  logic [LMC_TAG_IDX_W-1:0]    data_tags_complete_tag;
  lmc_resp_e                   data_tags_complete_resp;
  logic                        data_tags_select_enable;
  logic                        tags_data_pick_valid;
  logic [LMC_TAG_IDX_W-1:0]    tags_data_pick_tag;
  logic [LMC_AXI_ID_WIDTH-1:0] tags_data_pick_id;
  logic [7:0]                  tags_data_pick_last_beat;
  logic                        tags_data_pick_burst_end;
  lmc_resp_e                   tags_data_pick_resp;
  logic                        tags_data_bypass_head;
  logic [LMC_AXI_ID_WIDTH-1:0] tags_data_bypass_id;
  logic [7:0]                  tags_data_bypass_last_beat;
  logic                        tags_data_bypass_burst_end;
  logic                        data_tags_bypass_fire;

  lmc_host_read_tags u_read_tags (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .split_tags_alloc           (split_tags_alloc),
    .split_tags_id              (split_tags_id),
    .split_tags_last_beat       (split_tags_last_beat),
    .split_tags_burst_end       (split_tags_burst_end),
    .split_tags_decerr          (split_tags_decerr),
    .tags_split_available       (tags_split_available),
    .tags_split_tag             (tags_split_tag),
    .data_tags_complete         (data_tags_complete),
    .data_tags_complete_tag     (data_tags_complete_tag),
    .data_tags_complete_resp    (data_tags_complete_resp),
    .data_tags_select_enable    (data_tags_select_enable),
    .tags_data_pick_valid       (tags_data_pick_valid),
    .tags_data_pick_tag         (tags_data_pick_tag),
    .tags_data_pick_id          (tags_data_pick_id),
    .tags_data_pick_last_beat   (tags_data_pick_last_beat),
    .tags_data_pick_burst_end   (tags_data_pick_burst_end),
    .tags_data_pick_resp        (tags_data_pick_resp),
    .slot_host_early_next_valid (slot_host_early_next_valid),
    .slot_host_early_next_tag   (slot_host_early_next_tag),
    .tags_data_bypass_head      (tags_data_bypass_head),
    .tags_data_bypass_id        (tags_data_bypass_id),
    .tags_data_bypass_last_beat (tags_data_bypass_last_beat),
    .tags_data_bypass_burst_end (tags_data_bypass_burst_end),
    .data_tags_bypass_fire      (data_tags_bypass_fire)
  );

  // Return read data
  lmc_host_read_data u_read_data (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .slot_all_cpl               (slot_all_cpl),
    .slot_host_early_cpl        (slot_host_early_cpl),
    .slot_host_early_next_valid (slot_host_early_next_valid),
    .slot_host_early_next_tag   (slot_host_early_next_tag),
    .queue_all_fwd              (queue_all_fwd),
    .host_queue_fwd_ready       (host_queue_fwd_ready),
    .data_tags_complete         (data_tags_complete),
    .data_tags_complete_tag     (data_tags_complete_tag),
    .data_tags_complete_resp    (data_tags_complete_resp),
    .data_tags_select_enable    (data_tags_select_enable),
    .tags_data_pick_valid       (tags_data_pick_valid),
    .tags_data_pick_tag         (tags_data_pick_tag),
    .tags_data_pick_id          (tags_data_pick_id),
    .tags_data_pick_last_beat   (tags_data_pick_last_beat),
    .tags_data_pick_burst_end   (tags_data_pick_burst_end),
    .tags_data_pick_resp        (tags_data_pick_resp),
    .tags_data_bypass_head      (tags_data_bypass_head),
    .tags_data_bypass_id        (tags_data_bypass_id),
    .tags_data_bypass_last_beat (tags_data_bypass_last_beat),
    .tags_data_bypass_burst_end (tags_data_bypass_burst_end),
    .data_tags_bypass_fire      (data_tags_bypass_fire),
    .axi_rid                    (axi_rid),
    .axi_rdata                  (axi_rdata),
    .axi_rresp                  (axi_rresp),
    .axi_rlast                  (axi_rlast),
    .axi_rvalid                 (axi_rvalid),
    .axi_rready                 (axi_rready)
  );

  // Split write bursts and answer on B
  logic write_decerr_event;
  logic write_idle_next;

  lmc_host_write u_write (
    .clk                (clk),
    .rst_n              (rst_n),
    .capacity_log2      (cfg.map.capacity_log2),
    .qos_threshold      (cfg.sched.qos_threshold),
    .accept_enable      (accept_enable),
    .data_enable        (init_host_open),
    .axi_awid           (axi_awid),
    .axi_awaddr         (axi_awaddr),
    .axi_awlen          (axi_awlen),
    .axi_awsize         (axi_awsize),
    .axi_awburst        (axi_awburst),
    .axi_awqos          (axi_awqos),
    .axi_awvalid        (axi_awvalid),
    .axi_awready        (axi_awready),
    .axi_wdata          (axi_wdata),
    .axi_wstrb          (axi_wstrb),
    .axi_wvalid         (axi_wvalid),
    .axi_wready         (axi_wready),
    .axi_bid            (axi_bid),
    .axi_bresp          (axi_bresp),
    .axi_bvalid         (axi_bvalid),
    .axi_bready         (axi_bready),
    .host_map_wr        (host_map_wr),
    .host_map_wr_valid  (host_map_wr_valid),
    .map_host_wr_ready  (map_host_wr_ready),
    .queue_host_wr_ack  (queue_host_wr_ack),
    .write_decerr_event (write_decerr_event),
    .write_idle_next    (write_idle_next)
  );

  // Register the safe-point flag from the state of the next cycle
  // A flag registered from the present state would still read idle in the cycle
  // after an AR or AW taken just before the hold rises, so the flag is loaded from
  // next-cycle values and always equals the decoded state of its own cycle.
  logic ar_fire;
  logic read_idle_next;

  assign ar_fire        = axi_arvalid && axi_arready;
  assign read_idle_next = split_tags_alloc ? (split_tags_burst_end && split_tags_decerr)
                          : (!split_burst_valid && !ar_fire
                             && (!host_map_rd_valid || map_host_rd_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_seq_idle <= 1'b1;
    end else begin
      host_seq_idle <= read_idle_next && write_idle_next;
    end
  end

  // Share the idle flag with the power unit
  assign host_pwr_idle = host_seq_idle;

  // Count the out-of-range accesses of each cycle, a read and a write at most
  logic [1:0] decerr_step;

  assign decerr_step = {1'b0, split_decerr_event} + {1'b0, write_decerr_event};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_regs_decerr <= '0;
    end else begin
      host_regs_decerr <= decerr_step;
    end
  end

endmodule

// Host port assertions

module lmc_axi_host_checker
  import lmc_pkg::*;
(
  input logic                          clk,
  input logic                          rst_n,
  input logic [LMC_AXI_ID_WIDTH-1:0]   axi_awid,
  input logic [LMC_AXI_ADDR_WIDTH-1:0] axi_awaddr,
  input logic [7:0]                    axi_awlen,
  input logic [2:0]                    axi_awsize,
  input logic [1:0]                    axi_awburst,
  input logic                          axi_awvalid,
  input logic                          axi_awready,
  input logic [LMC_AXI_DATA_WIDTH-1:0] axi_wdata,
  input logic [LMC_AXI_STRB_WIDTH-1:0] axi_wstrb,
  input logic                          axi_wlast,
  input logic                          axi_wvalid,
  input logic                          axi_wready,
  input logic [LMC_AXI_ID_WIDTH-1:0]   axi_bid,
  input logic [1:0]                    axi_bresp,
  input logic                          axi_bvalid,
  input logic                          axi_bready,
  input logic [LMC_AXI_ID_WIDTH-1:0]   axi_arid,
  input logic [LMC_AXI_ADDR_WIDTH-1:0] axi_araddr,
  input logic [7:0]                    axi_arlen,
  input logic [2:0]                    axi_arsize,
  input logic [1:0]                    axi_arburst,
  input logic                          axi_arvalid,
  input logic                          axi_arready,
  input logic [LMC_AXI_ID_WIDTH-1:0]   axi_rid,
  input logic [LMC_AXI_DATA_WIDTH-1:0] axi_rdata,
  input logic [1:0]                    axi_rresp,
  input logic                          axi_rlast,
  input logic                          axi_rvalid,
  input logic                          axi_rready,
  input logic                          init_host_open,
  input logic                          seq_host_hold,
  input lmc_host_rd_t                  host_map_rd,
  input logic                          host_map_rd_valid,
  input logic                          map_host_rd_ready,
  input lmc_host_wr_t                  host_map_wr,
  input logic                          host_map_wr_valid,
  input logic                          map_host_wr_ready,
  input lmc_rd_cpl_t                   slot_all_cpl,
  input lmc_rd_cpl_t                   slot_host_early_cpl,
  input lmc_rd_fwd_t                   queue_all_fwd,
  input logic                          host_queue_fwd_ready,
  input logic                          split_tags_alloc,
  input logic [LMC_TAG_IDX_W-1:0]      tags_split_tag,
  input logic [LMC_AXI_ID_WIDTH-1:0]   split_tags_id,
  input logic                          split_tags_decerr,
  input logic                          tags_split_available,
  input logic                          tags_data_pick_valid,
  input logic [LMC_TAG_IDX_W-1:0]      tags_data_pick_tag,
  input logic                          data_tags_select_enable,
  input logic                          data_tags_bypass_fire,
  input logic [LMC_TAG_IDX_W-1:0]      tags_bypass_tag,
  input logic                          tags_data_bypass_head,
  input logic [LMC_AXI_ID_WIDTH-1:0]   tags_data_bypass_id,
  input logic [7:0]                    tags_data_bypass_last_beat,
  input logic                          tags_data_bypass_burst_end,
  input logic [LMC_HOST_READS-1:0]     tags_head,
  input logic [LMC_HOST_READS-1:0][LMC_AXI_ID_WIDTH-1:0] tags_id,
  input logic [LMC_HOST_READS-1:0][7:0] tags_last_beat,
  input logic [LMC_HOST_READS-1:0]     tags_burst_end,
  input logic                          data_tags_complete,
  input logic [LMC_TAG_IDX_W-1:0]      data_tags_complete_tag,
  input logic [2:0]                    r_occupancy,
  input logic                          data_early_host,
  input logic                          host_seq_idle,
  input logic                          read_burst_valid,
  input logic                          write_gen_active,
  input logic [LMC_HOST_READS-1:0]     tags_tail_match
);

  localparam int unsigned TAGS = LMC_HOST_READS;
  localparam int unsigned IDS  = 1 << LMC_AXI_ID_WIDTH;

  // Slave outputs hold until their handshake
  a_r_stable : assert property (@(posedge clk) disable iff (!rst_n)
    axi_rvalid && !axi_rready |=> axi_rvalid
    && $stable({axi_rid, axi_rdata, axi_rresp, axi_rlast}));

  a_b_stable : assert property (@(posedge clk) disable iff (!rst_n)
    axi_bvalid && !axi_bready |=> axi_bvalid && $stable({axi_bid, axi_bresp}));

  // Accesses to the request pipeline hold, except for the wait count, which counts every cycle
  a_map_rd_stable : assert property (@(posedge clk) disable iff (!rst_n)
    host_map_rd_valid && !map_host_rd_ready |=> host_map_rd_valid
    && $stable({host_map_rd.block, host_map_rd.id, host_map_rd.qos_high, host_map_rd.tag}));

  a_map_wr_stable : assert property (@(posedge clk) disable iff (!rst_n)
    host_map_wr_valid && !map_host_wr_ready |=> host_map_wr_valid
    && $stable({host_map_wr.block, host_map_wr.qos_high, host_map_wr.strb, host_map_wr.data}));

  a_map_rd_ages : assert property (@(posedge clk) disable iff (!rst_n)
    host_map_rd_valid && !map_host_rd_ready |=> host_map_rd.waited == lmc_wait_step($past(host_map_rd.waited)));

  a_map_wr_ages : assert property (@(posedge clk) disable iff (!rst_n)
    host_map_wr_valid && !map_host_wr_ready |=> host_map_wr.waited == lmc_wait_step($past(host_map_wr.waited)));

  // Every access has waited at least the cycle of its own handshake
  a_map_rd_counted : assert property (@(posedge clk) disable iff (!rst_n)
    host_map_rd_valid |-> host_map_rd.waited != '0);

  a_map_wr_counted : assert property (@(posedge clk) disable iff (!rst_n)
    host_map_wr_valid |-> host_map_wr.waited != '0);

  // Master inputs hold until their handshake
  a_ar_stable : assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && !axi_arready |=> axi_arvalid
    && $stable({axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst}));

  a_aw_stable : assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid && !axi_awready |=> axi_awvalid
    && $stable({axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst}));

  a_w_stable : assert property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid && !axi_wready |=> axi_wvalid && $stable({axi_wdata, axi_wstrb, axi_wlast}));

  a_fwd_stable : assert property (@(posedge clk) disable iff (!rst_n)
    queue_all_fwd.valid && (queue_all_fwd.tag.kind == LMC_RET_HOST) && !host_queue_fwd_ready
    |=> queue_all_fwd.valid && $stable(queue_all_fwd));

  // No transfer is taken in reset or before the port opens
  // A run can start in reset with no reset edge, so flops take their reset
  // value at the first clock edge and the check starts one edge later
  bit clk_seen = 1'b0;

  always @(posedge clk) begin
    clk_seen <= 1'b1;
  end

  a_closed_in_reset : assert property (@(posedge clk)
    clk_seen && !rst_n |-> !axi_arready && !axi_awready && !axi_wready);

  a_closed_before_open : assert property (@(posedge clk) disable iff (!rst_n)
    !init_host_open |-> !axi_arready && !axi_awready && !axi_wready);

  a_hold_stops_bursts : assert property (@(posedge clk) disable iff (!rst_n)
    seq_host_hold |-> !axi_arready && !axi_awready);

  // Check the registered safe-point flag against the state it describes
  a_idle_exact : assert property (@(posedge clk) disable iff (!rst_n)
    host_seq_idle == (!read_burst_valid && !host_map_rd_valid && !write_gen_active
                      && !host_map_wr_valid));

  // At most one line leaves for the R channel per cycle, and the stage never overflows
  logic select_fire;

  assign select_fire = tags_data_pick_valid && data_tags_select_enable;

  a_one_retire : assert property (@(posedge clk) disable iff (!rst_n)
    !(select_fire && data_tags_bypass_fire));

  a_r_stage_bound : assert property (@(posedge clk) disable iff (!rst_n)
    r_occupancy <= 3'd3);

  // Track the tag pool and the return order of every ID
  logic [TAGS-1:0]                       allocated;
  logic [TAGS-1:0]                       completed;
  logic [TAGS-1:0][LMC_AXI_ID_WIDTH-1:0] tag_id;
  logic [TAGS-1:0][15:0]                 tag_order;
  logic [IDS-1:0][15:0]                  id_issued;
  logic [IDS-1:0][15:0]                  id_returned;
  logic                                  retire_fire;
  logic [LMC_TAG_IDX_W-1:0]              retire_tag;
  logic                                  cpl_host;
  logic                                  early_host;
  logic                                  bypass_last_q;
  logic [LMC_TAG_IDX_W-1:0]              bypass_tag;

  assign cpl_host    = slot_all_cpl.valid && (slot_all_cpl.tag.kind == LMC_RET_HOST) && !bypass_last_q;
  assign early_host  = slot_host_early_cpl.valid && (slot_host_early_cpl.tag.kind == LMC_RET_HOST);
  assign bypass_tag  = cpl_host ? slot_all_cpl.tag.index : slot_host_early_cpl.tag.index;
  assign retire_fire = select_fire || data_tags_bypass_fire;
  assign retire_tag  = data_tags_bypass_fire ? bypass_tag : tags_data_pick_tag;

  // Remember a bypass from the early completion, whose line completes again in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_last_q <= 1'b0;
    end else begin
      bypass_last_q <= data_tags_bypass_fire && !cpl_host;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated   <= '0;
      completed   <= '0;
      id_issued   <= '0;
      id_returned <= '0;
    end else begin
      if (retire_fire) begin
        allocated[retire_tag] <= 1'b0;
        completed[retire_tag] <= 1'b0;
        id_returned[tag_id[retire_tag]] <= id_returned[tag_id[retire_tag]] + 16'd1;
      end
      if (data_tags_complete) begin
        completed[data_tags_complete_tag] <= 1'b1;
      end
      if (split_tags_alloc) begin
        allocated[tags_split_tag] <= 1'b1;
        completed[tags_split_tag] <= split_tags_decerr;
        tag_id[tags_split_tag]    <= split_tags_id;
        tag_order[tags_split_tag] <= id_issued[split_tags_id];
        id_issued[split_tags_id]  <= id_issued[split_tags_id] + 16'd1;
      end
    end
  end

  a_alloc_free_tag : assert property (@(posedge clk) disable iff (!rst_n)
    split_tags_alloc |-> !allocated[tags_split_tag]);

  a_pool_count : assert property (@(posedge clk) disable iff (!rst_n)
    tags_split_available == ($countones(allocated) < TAGS));

  a_retire_allocated : assert property (@(posedge clk) disable iff (!rst_n)
    retire_fire |-> allocated[retire_tag]);

  a_select_completed : assert property (@(posedge clk) disable iff (!rst_n)
    select_fire |-> completed[tags_data_pick_tag]);

  a_complete_once : assert property (@(posedge clk) disable iff (!rst_n)
    data_tags_complete |-> allocated[data_tags_complete_tag]
    && !completed[data_tags_complete_tag]);

  a_cpl_expected : assert property (@(posedge clk) disable iff (!rst_n)
    cpl_host |-> allocated[slot_all_cpl.tag.index] && !completed[slot_all_cpl.tag.index]);

  a_early_expected : assert property (@(posedge clk) disable iff (!rst_n)
    early_host |-> allocated[slot_host_early_cpl.tag.index] && !completed[slot_host_early_cpl.tag.index]);

  // The read data registers the early valid from the tag named a cycle ahead
  a_early_valid_ahead : assert property (@(posedge clk) disable iff (!rst_n)
    data_early_host == early_host);

  a_bypass_source : assert property (@(posedge clk) disable iff (!rst_n)
    data_tags_bypass_fire |-> cpl_host || early_host);

  // The flags registered a cycle ahead equal the tag state of the candidate now
  a_bypass_ahead : assert property (@(posedge clk) disable iff (!rst_n)
    (cpl_host || early_host) |-> (tags_bypass_tag == bypass_tag)
                                 && (tags_data_bypass_head == tags_head[bypass_tag])
                                 && (tags_data_bypass_id == tags_id[bypass_tag])
                                 && (tags_data_bypass_last_beat == tags_last_beat[bypass_tag])
                                 && (tags_data_bypass_burst_end == tags_burst_end[bypass_tag]));

  a_fwd_expected : assert property (@(posedge clk) disable iff (!rst_n)
    queue_all_fwd.valid && (queue_all_fwd.tag.kind == LMC_RET_HOST)
    |-> allocated[queue_all_fwd.tag.index] && !completed[queue_all_fwd.tag.index]);

  // Every ID has at most one newest tag
  a_one_tail : assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(tags_tail_match));

  a_id_order : assert property (@(posedge clk) disable iff (!rst_n)
    retire_fire |-> tag_order[retire_tag] == id_returned[tag_id[retire_tag]]);

  // WLAST must close exactly the beats that AWLEN announced, in AW order
  int unsigned aw_lengths[$];
  int unsigned w_lengths[$];
  int unsigned w_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lengths.delete();
      w_lengths.delete();
      w_beats <= 0;
    end else begin
      if (axi_awvalid && axi_awready) begin
        aw_lengths.push_back(int'(axi_awlen) + 1);
      end
      if (axi_wvalid && axi_wready) begin
        if (axi_wlast) begin
          w_lengths.push_back(w_beats + 1);
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
      if (aw_lengths.size() > 0 && w_lengths.size() > 0) begin
        a_wlast_matches_awlen : assert (aw_lengths[0] == w_lengths[0])
          else $error("WLAST after %0d beats, AWLEN announced %0d", w_lengths[0], aw_lengths[0]);
        void'(aw_lengths.pop_front());
        void'(w_lengths.pop_front());
      end
    end
  end

endmodule

bind lmc_axi_host lmc_axi_host_checker u_checker (
  .clk                        (clk),
  .rst_n                      (rst_n),
  .axi_awid                   (axi_awid),
  .axi_awaddr                 (axi_awaddr),
  .axi_awlen                  (axi_awlen),
  .axi_awsize                 (axi_awsize),
  .axi_awburst                (axi_awburst),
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
  .slot_all_cpl               (slot_all_cpl),
  .slot_host_early_cpl        (slot_host_early_cpl),
  .queue_all_fwd              (queue_all_fwd),
  .host_queue_fwd_ready       (host_queue_fwd_ready),
  .split_tags_alloc           (split_tags_alloc),
  .tags_split_tag             (tags_split_tag),
  .split_tags_id              (split_tags_id),
  .split_tags_decerr          (split_tags_decerr),
  .tags_split_available       (tags_split_available),
  .tags_data_pick_valid       (tags_data_pick_valid),
  .tags_data_pick_tag         (tags_data_pick_tag),
  .data_tags_select_enable    (data_tags_select_enable),
  .data_tags_bypass_fire      (data_tags_bypass_fire),
  .tags_bypass_tag            (u_read_tags.bypass_tag),
  .tags_data_bypass_head      (tags_data_bypass_head),
  .tags_data_bypass_id        (tags_data_bypass_id),
  .tags_data_bypass_last_beat (tags_data_bypass_last_beat),
  .tags_data_bypass_burst_end (tags_data_bypass_burst_end),
  .tags_head                  (u_read_tags.head_q),
  .tags_id                    (u_read_tags.id_q),
  .tags_last_beat             (u_read_tags.last_beat_q),
  .tags_burst_end             (u_read_tags.burst_end_q),
  .data_tags_complete         (data_tags_complete),
  .data_tags_complete_tag     (data_tags_complete_tag),
  .r_occupancy                (u_read_data.r_occupancy),
  .data_early_host            (u_read_data.early_host_s0),
  .host_seq_idle              (host_seq_idle),
  .read_burst_valid           (split_burst_valid),
  .write_gen_active           (u_write.gen_active),
  .tags_tail_match            (u_read_tags.tail_match)
);

// Read burst splitter

module lmc_host_read_split
  import lmc_pkg::*;
(
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic [LMC_BLOCK_SEL_W-1:0]      capacity_log2,
  input  logic [3:0]                      qos_threshold,
  input  logic                            accept_enable,
  input  logic [LMC_AXI_ID_WIDTH-1:0]     axi_arid,
  input  logic [LMC_AXI_ADDR_WIDTH-1:0]   axi_araddr,
  input  logic [7:0]                      axi_arlen,
  input  logic [2:0]                      axi_arsize,
  input  logic [1:0]                      axi_arburst,
  input  logic [3:0]                      axi_arqos,
  input  logic                            axi_arvalid,
  output logic                            axi_arready,
  output lmc_host_rd_t                    host_map_rd,
  output logic                            host_map_rd_valid,
  input  logic                            map_host_rd_ready,
  input  logic                            tags_split_available,
  input  logic [LMC_TAG_IDX_W-1:0]        tags_split_tag,
  output logic                            split_tags_alloc,
  output logic [LMC_AXI_ID_WIDTH-1:0]     split_tags_id,
  output logic [7:0]                      split_tags_last_beat,
  output logic                            split_tags_burst_end,
  output logic                            split_tags_decerr,
  output logic                            split_decerr_event,
  output logic                            split_burst_valid
);

  // Keep the burst that is still being split
  logic                          burst_valid_q;
  logic [LMC_AXI_ADDR_WIDTH-1:0] burst_addr_q;
  logic [7:0]                    burst_len_q;
  logic [2:0]                    burst_size_q;
  logic [1:0]                    burst_type_q;
  logic [8:0]                    burst_left_q;
  logic [LMC_AXI_ID_WIDTH-1:0]   burst_id_q;
  logic                          burst_qos_q;
  logic [LMC_WAIT_W-1:0]         burst_waited_q;

  logic ar_fire;

  assign axi_arready = accept_enable && !burst_valid_q;
  assign ar_fire     = axi_arvalid && axi_arready;

  // Split from the held burst, or straight from the AR channel
  logic [LMC_AXI_ADDR_WIDTH-1:0] source_addr;
  logic [7:0]                    source_len;
  logic [2:0]                    source_size;
  logic [1:0]                    source_type;
  logic [8:0]                    source_left;
  logic [LMC_AXI_ID_WIDTH-1:0]   source_id;
  logic                          source_qos;
  logic [LMC_WAIT_W-1:0]         source_waited;

  always_comb begin
    if (burst_valid_q) begin
      source_addr   = burst_addr_q;
      source_len    = burst_len_q;
      source_size   = burst_size_q;
      source_type   = burst_type_q;
      source_left   = burst_left_q;
      source_id     = burst_id_q;
      source_qos    = burst_qos_q;
      source_waited = burst_waited_q;
    end else begin
      source_addr   = axi_araddr;
      source_len    = axi_arlen;
      source_size   = axi_arsize;
      source_type   = axi_arburst;
      source_left   = {1'b0, axi_arlen} + 9'd1;
      source_id     = axi_arid;
      source_qos    = axi_arqos >= qos_threshold;
      source_waited = '0;
    end
  end

  logic [LMC_BLOCK_W-1:0]        access_block;
  logic [8:0]                    access_beats;
  logic                          access_last;
  logic                          access_decerr;
  logic [LMC_AXI_ADDR_WIDTH-1:0] access_next_addr;

  lmc_host_split u_split (
    .addr          (source_addr),
    .size          (source_size),
    .burst         (source_type),
    .len           (source_len),
    .beats_left    (source_left),
    .capacity_log2 (capacity_log2),
    .block         (access_block),
    .access_beats  (access_beats),
    .access_last   (access_last),
    .access_decerr (access_decerr),
    .next_addr     (access_next_addr)
  );

  // Issue one access per cycle when a tag and the output register are free
  logic split_valid;
  logic output_free;
  logic split_fire;

  assign split_valid = burst_valid_q || ar_fire;
  assign output_free = !host_map_rd_valid || map_host_rd_ready;
  assign split_fire  = split_valid && output_free && tags_split_available;

  assign split_tags_alloc    = split_fire;
  assign split_tags_id       = source_id;
  assign split_tags_last_beat = 8'(access_beats - 9'd1);
  assign split_tags_burst_end = access_last;
  assign split_tags_decerr   = access_decerr;
  assign split_decerr_event  = split_fire && access_decerr;

  // Hold the rest of the burst
  logic burst_load;

  assign burst_load = (ar_fire && !split_fire) || (split_fire && !access_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid_q <= 1'b0;
    end else if (split_fire) begin
      burst_valid_q <= !access_last;
    end else if (ar_fire) begin
      burst_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_load) begin
      burst_len_q  <= source_len;
      burst_size_q <= source_size;
      burst_type_q <= source_type;
      burst_id_q   <= source_id;
      burst_qos_q  <= source_qos;
      if (split_fire) begin
        burst_addr_q <= access_next_addr;
        burst_left_q <= source_left - access_beats;
      end else begin
        burst_addr_q <= source_addr;
        burst_left_q <= source_left;
      end
    end
  end

  // Age the held burst from its AR handshake
  always_ff @(posedge clk) begin
    if (burst_valid_q || ar_fire) begin
      burst_waited_q <= lmc_wait_step(source_waited);
    end
  end

  // Register the access for the request pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_map_rd_valid <= 1'b0;
    end else if (output_free) begin
      host_map_rd_valid <= split_fire && !access_decerr;
    end
  end

  always_ff @(posedge clk) begin
    if (split_fire && !access_decerr) begin
      host_map_rd.block    <= access_block;
      host_map_rd.id       <= source_id;
      host_map_rd.qos_high <= source_qos;
      host_map_rd.tag      <= tags_split_tag;
      host_map_rd.waited   <= lmc_wait_step(source_waited);
    end else if (host_map_rd_valid) begin
      host_map_rd.waited <= lmc_wait_step(host_map_rd.waited);
    end
  end

  assign split_burst_valid = burst_valid_q;

endmodule

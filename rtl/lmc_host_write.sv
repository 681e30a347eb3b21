// Write bursts, W data gathering and B responses

module lmc_host_write
  import lmc_pkg::*;
#(
  parameter int unsigned BURSTS  = 8,
  parameter int unsigned W_DEPTH = 4
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic [LMC_BLOCK_SEL_W-1:0]    capacity_log2,
  input  logic [3:0]                    qos_threshold,
  input  logic                          accept_enable,
  input  logic                          data_enable,
  input  logic [LMC_AXI_ID_WIDTH-1:0]   axi_awid,
  input  logic [LMC_AXI_ADDR_WIDTH-1:0] axi_awaddr,
  input  logic [7:0]                    axi_awlen,
  input  logic [2:0]                    axi_awsize,
  input  logic [1:0]                    axi_awburst,
  input  logic [3:0]                    axi_awqos,
  input  logic                          axi_awvalid,
  output logic                          axi_awready,
  input  logic [LMC_AXI_DATA_WIDTH-1:0] axi_wdata,
  input  logic [LMC_AXI_STRB_WIDTH-1:0] axi_wstrb,
  input  logic                          axi_wvalid,
  output logic                          axi_wready,
  output logic [LMC_AXI_ID_WIDTH-1:0]   axi_bid,
  output logic [1:0]                    axi_bresp,
  output logic                          axi_bvalid,
  input  logic                          axi_bready,
  output lmc_host_wr_t                  host_map_wr,
  output logic                          host_map_wr_valid,
  input  logic                          map_host_wr_ready,
  input  logic                          queue_host_wr_ack,
  output logic                          write_decerr_event,
  output logic                          write_idle_next
);

  localparam int unsigned BURST_PTR_W = $clog2(BURSTS);
  localparam int unsigned W_PTR_W     = $clog2(W_DEPTH);
  localparam int unsigned COUNT_W     = 16;

  // Pointers wrap by overflow, so both depths must be powers of two
  if ((BURSTS & (BURSTS - 1)) != 0 || (W_DEPTH & (W_DEPTH - 1)) != 0) begin : g_bad_depth
    $error("lmc_host_write: BURSTS and W_DEPTH must be powers of two");
  end

  // Accepted bursts in AW order
  typedef struct packed {
    logic [LMC_AXI_ADDR_WIDTH-1:0] addr;
    logic [7:0]                    len;
    logic [2:0]                    size;
    logic [1:0]                    burst;
    logic [LMC_AXI_ID_WIDTH-1:0]   id;
    logic                          qos_high;
  } aw_entry_t;

  // Outcome of a burst once every access is generated
  typedef struct packed {
    logic               decerr;
    logic [COUNT_W-1:0] end_count;
  } b_entry_t;

  aw_entry_t [BURSTS-1:0]  aw_entry_q;
  b_entry_t [BURSTS-1:0]   b_entry_q;
  logic [BURST_PTR_W:0]    alloc_ptr_q;
  logic [BURST_PTR_W:0]    gen_ptr_q;
  logic [BURST_PTR_W:0]    head_ptr_q;
  logic [BURST_PTR_W:0]    burst_count;
  logic                    aw_fire;

  assign burst_count = alloc_ptr_q - head_ptr_q;
  assign axi_awready = accept_enable && (32'(burst_count) < BURSTS);
  assign aw_fire     = axi_awvalid && axi_awready;

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_entry_q[alloc_ptr_q[BURST_PTR_W-1:0]] <= '{
        addr:     axi_awaddr,
        len:      axi_awlen,
        size:     axi_awsize,
        burst:    axi_awburst,
        id:       axi_awid,
        qos_high: axi_awqos >= qos_threshold
      };
    end
  end

  // Age every burst from its AW handshake
  logic [BURSTS-1:0][LMC_WAIT_W-1:0] aw_waited_q;

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < BURSTS; index++) begin
      if (aw_fire && (alloc_ptr_q[BURST_PTR_W-1:0] == BURST_PTR_W'(index))) begin
        aw_waited_q[index] <= lmc_wait_step('0);
      end else begin
        aw_waited_q[index] <= lmc_wait_step(aw_waited_q[index]);
      end
    end
  end

  // W beats, which may arrive before their AW
  logic [W_DEPTH-1:0][LMC_AXI_DATA_WIDTH-1:0] w_data_q;
  logic [W_DEPTH-1:0][LMC_AXI_STRB_WIDTH-1:0] w_strb_q;
  logic [W_PTR_W:0]                           w_count_q;
  logic [W_PTR_W-1:0]                         w_head_q;
  logic [W_PTR_W-1:0]                         w_tail_q;
  logic                                       w_fire;
  logic                                       w_pop;

  assign axi_wready = data_enable && (32'(w_count_q) < W_DEPTH);
  assign w_fire     = axi_wvalid && axi_wready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_count_q <= '0;
      w_head_q  <= '0;
      w_tail_q  <= '0;
    end else begin
      w_count_q <= w_count_q + (W_PTR_W + 1)'(w_fire) - (W_PTR_W + 1)'(w_pop);
      if (w_fire) begin
        w_tail_q <= w_tail_q + W_PTR_W'(1);
      end
      if (w_pop) begin
        w_head_q <= w_head_q + W_PTR_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_fire) begin
      w_data_q[w_tail_q] <= axi_wdata;
      w_strb_q[w_tail_q] <= axi_wstrb;
    end
  end

  // Age every W beat from its handshake
  logic [W_DEPTH-1:0][LMC_WAIT_W-1:0] w_waited_q;

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < W_DEPTH; index++) begin
      if (w_fire && (w_tail_q == W_PTR_W'(index))) begin
        w_waited_q[index] <= lmc_wait_step('0);
      end else begin
        w_waited_q[index] <= lmc_wait_step(w_waited_q[index]);
      end
    end
  end

  // Split the oldest burst that still has beats to take
  logic [LMC_AXI_ADDR_WIDTH-1:0] gen_entry_addr;
  logic [7:0]                    gen_entry_len;
  logic [2:0]                    gen_entry_size;
  logic [1:0]                    gen_entry_burst;
  logic                          gen_entry_qos;
  logic                          gen_active;
  logic                          gen_first_q;
  logic [LMC_AXI_ADDR_WIDTH-1:0] gen_addr_q;
  logic [8:0]                    gen_left_q;
  logic                          gen_decerr_q;
  logic [8:0]                    beat_count_q;
  logic [LMC_AXI_ADDR_WIDTH-1:0] source_addr;
  logic [8:0]                    source_left;

  assign gen_entry_addr  = aw_entry_q[gen_ptr_q[BURST_PTR_W-1:0]].addr;
  assign gen_entry_len   = aw_entry_q[gen_ptr_q[BURST_PTR_W-1:0]].len;
  assign gen_entry_size  = aw_entry_q[gen_ptr_q[BURST_PTR_W-1:0]].size;
  assign gen_entry_burst = aw_entry_q[gen_ptr_q[BURST_PTR_W-1:0]].burst;
  assign gen_entry_qos   = aw_entry_q[gen_ptr_q[BURST_PTR_W-1:0]].qos_high;
  assign gen_active      = gen_ptr_q != alloc_ptr_q;
  assign source_addr     = gen_first_q ? gen_entry_addr : gen_addr_q;
  assign source_left     = gen_first_q ? ({1'b0, gen_entry_len} + 9'd1) : gen_left_q;

  logic [LMC_BLOCK_W-1:0]        access_block;
  logic [8:0]                    access_beats;
  logic                          access_last;
  logic                          access_decerr;
  logic [LMC_AXI_ADDR_WIDTH-1:0] access_next_addr;

  lmc_host_split u_split (
    .addr          (source_addr),
    .size          (gen_entry_size),
    .burst         (gen_entry_burst),
    .len           (gen_entry_len),
    .beats_left    (source_left),
    .capacity_log2 (capacity_log2),
    .block         (access_block),
    .access_beats  (access_beats),
    .access_last   (access_last),
    .access_decerr (access_decerr),
    .next_addr     (access_next_addr)
  );

  // Take a beat when its access can leave, or when it is not the access's last
  logic beat_closes;
  logic output_free;
  logic access_done;
  logic burst_done;
  logic access_send;

  assign beat_closes = (beat_count_q + 9'd1) == access_beats;
  assign output_free = !host_map_wr_valid || map_host_wr_ready;
  assign w_pop       = gen_active && (w_count_q != '0)
                       && (!beat_closes || access_decerr || output_free);
  assign access_done = w_pop && beat_closes;
  assign burst_done  = access_done && access_last;
  assign access_send = access_done && !access_decerr;

  // Merge the beat into the line under its strobes
  logic [LMC_AXI_DATA_WIDTH-1:0] gather_data_q;
  logic [LMC_AXI_STRB_WIDTH-1:0] gather_strb_q;
  logic [LMC_AXI_DATA_WIDTH-1:0] merged_data;
  logic [LMC_AXI_STRB_WIDTH-1:0] merged_strb;
  logic [LMC_AXI_DATA_WIDTH-1:0] beat_data;
  logic [LMC_AXI_STRB_WIDTH-1:0] beat_strb;

  assign beat_data   = w_data_q[w_head_q];
  assign beat_strb   = w_strb_q[w_head_q];
  assign merged_strb = gather_strb_q | beat_strb;

  always_comb begin
    for (int unsigned lane = 0; lane < LMC_AXI_STRB_WIDTH; lane++) begin
      merged_data[lane*8 +: 8] = beat_strb[lane] ? beat_data[lane*8 +: 8]
                                                 : gather_data_q[lane*8 +: 8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_strb_q <= '0;
      beat_count_q  <= '0;
    end else if (w_pop) begin
      gather_strb_q <= access_done ? '0 : merged_strb;
      beat_count_q  <= access_done ? '0 : beat_count_q + 9'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (w_pop && !access_done) begin
      gather_data_q <= merged_data;
    end
  end

  // Step to the next access or burst
  logic [COUNT_W-1:0] gen_count_q;
  logic [COUNT_W-1:0] gen_count_next;

  assign gen_count_next = gen_count_q + COUNT_W'(access_send);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_first_q  <= 1'b1;
      gen_decerr_q <= 1'b0;
      gen_ptr_q    <= '0;
      gen_count_q  <= '0;
    end else if (access_done) begin
      gen_first_q  <= access_last;
      gen_decerr_q <= !access_last && (gen_decerr_q || access_decerr);
      gen_ptr_q    <= gen_ptr_q + (BURST_PTR_W + 1)'(access_last);
      gen_count_q  <= gen_count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (access_done && !access_last) begin
      gen_addr_q <= access_next_addr;
      gen_left_q <= source_left - access_beats;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_done) begin
      b_entry_q[gen_ptr_q[BURST_PTR_W-1:0]] <= '{
        decerr:    gen_decerr_q || access_decerr,
        end_count: gen_count_next
      };
    end
  end

  // Count an access from the later of its AW handshake and its closing W beat
  logic [LMC_WAIT_W-1:0] burst_waited;
  logic [LMC_WAIT_W-1:0] beat_waited;
  logic [LMC_WAIT_W-1:0] access_waited;

  assign burst_waited  = aw_waited_q[gen_ptr_q[BURST_PTR_W-1:0]];
  assign beat_waited   = w_waited_q[w_head_q];
  assign access_waited = (burst_waited < beat_waited) ? burst_waited : beat_waited;

  // Register the access for the request pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_map_wr_valid <= 1'b0;
    end else if (output_free) begin
      host_map_wr_valid <= access_send;
    end
  end

  always_ff @(posedge clk) begin
    if (access_send) begin
      host_map_wr.block    <= access_block;
      host_map_wr.qos_high <= gen_entry_qos;
      host_map_wr.strb     <= merged_strb;
      host_map_wr.data     <= merged_data;
      host_map_wr.waited   <= lmc_wait_step(access_waited);
    end else if (host_map_wr_valid) begin
      host_map_wr.waited <= lmc_wait_step(host_map_wr.waited);
    end
  end

  // Count acks, which come in pipeline order
  logic [COUNT_W-1:0] ack_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_count_q <= '0;
    end else if (queue_host_wr_ack) begin
      ack_count_q <= ack_count_q + COUNT_W'(1);
    end
  end

  // Respond for the oldest burst once every one of its accesses is acked
  b_entry_t           head_b;
  logic [COUNT_W-1:0] head_margin;
  logic               head_complete;
  logic               b_load;

  assign head_b        = b_entry_q[head_ptr_q[BURST_PTR_W-1:0]];
  assign head_margin   = ack_count_q - head_b.end_count;
  assign head_complete = (head_ptr_q != gen_ptr_q) && !head_margin[COUNT_W-1];
  assign b_load        = head_complete && (!axi_bvalid || axi_bready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_bvalid  <= 1'b0;
      head_ptr_q  <= '0;
      alloc_ptr_q <= '0;
    end else begin
      if (b_load) begin
        axi_bvalid <= 1'b1;
        head_ptr_q <= head_ptr_q + (BURST_PTR_W + 1)'(1);
      end else if (axi_bready) begin
        axi_bvalid <= 1'b0;
      end
      if (aw_fire) begin
        alloc_ptr_q <= alloc_ptr_q + (BURST_PTR_W + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      axi_bid   <= aw_entry_q[head_ptr_q[BURST_PTR_W-1:0]].id;
      axi_bresp <= head_b.decerr ? LMC_RESP_DECERR : LMC_RESP_OKAY;
    end
  end

  assign write_decerr_event = access_done && access_decerr;

  // Report whether the next cycle holds no burst or access
  logic [BURST_PTR_W:0] gen_ptr_next;
  logic [BURST_PTR_W:0] alloc_ptr_next;
  logic                 output_valid_next;

  assign gen_ptr_next      = gen_ptr_q + (BURST_PTR_W + 1)'(burst_done);
  assign alloc_ptr_next    = alloc_ptr_q + (BURST_PTR_W + 1)'(aw_fire);
  assign output_valid_next = output_free ? access_send : host_map_wr_valid;
  assign write_idle_next   = (gen_ptr_next == alloc_ptr_next) && !output_valid_next;

endmodule

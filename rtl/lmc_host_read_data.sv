// Read data buffer and R channel

module lmc_host_read_data
  import lmc_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  // Corrected words are counted by the slot engine, not here
  /* verilator lint_off UNUSEDSIGNAL */
  input  lmc_rd_cpl_t                   slot_all_cpl,
  input  lmc_rd_cpl_t                   slot_host_early_cpl,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                          slot_host_early_next_valid,
  // The read tags take the index, the read data only the kind
  /* verilator lint_off UNUSEDSIGNAL */
  input  lmc_ret_tag_t                  slot_host_early_next_tag,
  /* verilator lint_on UNUSEDSIGNAL */
  // Per-word poison is for copies, the response already covers the host
  /* verilator lint_off UNUSEDSIGNAL */
  input  lmc_rd_fwd_t                   queue_all_fwd,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                          host_queue_fwd_ready,
  output logic                          data_tags_complete,
  output logic [LMC_TAG_IDX_W-1:0]      data_tags_complete_tag,
  output lmc_resp_e                     data_tags_complete_resp,
  output logic                          data_tags_select_enable,
  input  logic                          tags_data_pick_valid,
  input  logic [LMC_TAG_IDX_W-1:0]      tags_data_pick_tag,
  input  logic [LMC_AXI_ID_WIDTH-1:0]   tags_data_pick_id,
  input  logic [7:0]                    tags_data_pick_last_beat,
  input  logic                          tags_data_pick_burst_end,
  input  lmc_resp_e                     tags_data_pick_resp,
  input  logic                          tags_data_bypass_head,
  input  logic [LMC_AXI_ID_WIDTH-1:0]   tags_data_bypass_id,
  input  logic [7:0]                    tags_data_bypass_last_beat,
  input  logic                          tags_data_bypass_burst_end,
  output logic                          data_tags_bypass_fire,
  output logic [LMC_AXI_ID_WIDTH-1:0]   axi_rid,
  output logic [LMC_AXI_DATA_WIDTH-1:0] axi_rdata,
  output logic [1:0]                    axi_rresp,
  output logic                          axi_rlast,
  output logic                          axi_rvalid,
  input  logic                          axi_rready
);

  localparam int unsigned LINES     = LMC_HOST_READS;
  localparam int unsigned SKID      = 2;
  localparam int unsigned R_ENTRIES = SKID + 1;

  // One line on its way to the R channel
  typedef struct packed {
    logic [LMC_AXI_ID_WIDTH-1:0] id;
    logic [7:0]                  last_beat;
    logic                        burst_end;
    lmc_resp_e                   resp;
    logic [LMC_LINE_BITS-1:0]    data;
  } r_line_t;

  // Line captured from the buffer or the bypass
  typedef struct packed {
    logic [LMC_TAG_IDX_W-1:0] tag;
    lmc_resp_e                resp;
    logic [LMC_LINE_BITS-1:0] data;
  } fill_line_t;

  // Take completions of host reads
  // A line that went to the R register from the early completion arrives
  // again on slot_all_cpl in the next cycle and is dropped there. A line that
  // did not may still bypass from slot_all_cpl, ahead of the next early line.
  // The early line's valid is registered here from the tag named a cycle
  // ahead, because the early completion bus settles late with its data.
  logic      early_host_q;
  logic      early_host_s0;
  lmc_resp_e early_resp_s0;
  logic      early_taken_q;
  logic      cpl_host_s0;
  lmc_resp_e cpl_resp_s0;
  logic      fwd_host_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_host_q <= 1'b0;
    end else begin
      early_host_q <= slot_host_early_next_valid && (slot_host_early_next_tag.kind == LMC_RET_HOST);
    end
  end

  assign early_host_s0 = early_host_q;
  assign early_resp_s0 = ((|slot_host_early_cpl.uncorrectable) || slot_host_early_cpl.phy_error)
                         ? LMC_RESP_SLVERR : LMC_RESP_OKAY;
  assign cpl_host_s0   = slot_all_cpl.valid && (slot_all_cpl.tag.kind == LMC_RET_HOST) && !early_taken_q;
  assign cpl_resp_s0   = ((|slot_all_cpl.uncorrectable) || slot_all_cpl.phy_error)
                         ? LMC_RESP_SLVERR : LMC_RESP_OKAY;
  assign fwd_host_s0   = queue_all_fwd.valid && (queue_all_fwd.tag.kind == LMC_RET_HOST);

  // Count R stage lines from registers only, to keep the pick path short
  logic                  read_valid_s1;
  logic [1:0]            skid_count_q;
  logic [2:0]            r_occupancy;
  logic                  r_finishing;
  logic [7:0]            r_beats_left_q;
  logic                  r_burst_end_q;

  assign r_occupancy = 3'(axi_rvalid) + 3'(skid_count_q) + 3'(read_valid_s1);
  assign r_finishing = axi_rvalid && axi_rready && (r_beats_left_q == 8'd0);

  assign data_tags_select_enable = 32'(r_occupancy) < R_ENTRIES;

  // Bypass an idle return path straight into the R register
  // The fire sets only valid flags. Every wide register loads whether or not
  // the line bypasses, because the fire arrives too late to enable them.
  logic      bypass_early_s0;
  lmc_resp_e bypass_resp_s0;

  assign bypass_early_s0       = !cpl_host_s0;
  assign bypass_resp_s0        = bypass_early_s0 ? early_resp_s0 : cpl_resp_s0;
  assign data_tags_bypass_fire = (cpl_host_s0 || early_host_s0) && tags_data_bypass_head
                                 && !tags_data_pick_valid && !read_valid_s1 && (skid_count_q == '0)
                                 && (!axi_rvalid || r_finishing);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_taken_q <= 1'b0;
    end else begin
      early_taken_q <= data_tags_bypass_fire && bypass_early_s0;
    end
  end

  // Capture completions in front of the buffer write port
  logic       cpl_capture_valid_q;
  fill_line_t cpl_capture_q;
  logic       fwd_capture_valid_q;
  fill_line_t fwd_capture_q;
  logic       cpl_take_s0;
  logic       fwd_take_s0;

  assign cpl_take_s0          = cpl_host_s0 && !data_tags_bypass_fire;
  assign host_queue_fwd_ready = !fwd_capture_valid_q || !cpl_capture_valid_q;
  assign fwd_take_s0          = fwd_host_s0 && host_queue_fwd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_capture_valid_q <= 1'b0;
      fwd_capture_valid_q <= 1'b0;
    end else begin
      cpl_capture_valid_q <= cpl_take_s0;
      fwd_capture_valid_q <= fwd_take_s0 || (fwd_capture_valid_q && cpl_capture_valid_q);
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_host_s0) begin
      cpl_capture_q.tag  <= slot_all_cpl.tag.index;
      cpl_capture_q.resp <= cpl_resp_s0;
      cpl_capture_q.data <= slot_all_cpl.data;
    end
  end

  always_ff @(posedge clk) begin
    if (fwd_take_s0) begin
      fwd_capture_q.tag  <= queue_all_fwd.tag.index;
      fwd_capture_q.resp <= queue_all_fwd.resp;
      fwd_capture_q.data <= queue_all_fwd.data;
    end
  end

  // Write the buffer, completions from the slot engine first
  fill_line_t buffer_write_s1;
  logic       buffer_write_valid_s1;

  assign buffer_write_valid_s1 = cpl_capture_valid_q || fwd_capture_valid_q;
  assign buffer_write_s1       = cpl_capture_valid_q ? cpl_capture_q : fwd_capture_q;

  assign data_tags_complete      = buffer_write_valid_s1;
  assign data_tags_complete_tag  = buffer_write_s1.tag;
  assign data_tags_complete_resp = buffer_write_s1.resp;

  // Store lines, one macro per 64-bit word
  logic                     select_fire_s0;
  logic [LMC_LINE_BITS-1:0] buffer_read_data_s1;

  assign select_fire_s0 = tags_data_pick_valid && data_tags_select_enable;

  for (genvar word = 0; word < LMC_WORDS; word++) begin : g_buffer_word
    lmc_ram_1r1w #(
      .WIDTH (LMC_WORD_BITS),
      .DEPTH (LINES)
    ) u_buffer_ram (
      .clk          (clk),
      .write_enable (buffer_write_valid_s1),
      .write_addr   (buffer_write_s1.tag),
      .write_data   (buffer_write_s1.data[word*LMC_WORD_BITS +: LMC_WORD_BITS]),
      .read_enable  (select_fire_s0),
      .read_addr    (tags_data_pick_tag),
      .read_data    (buffer_read_data_s1[word*LMC_WORD_BITS +: LMC_WORD_BITS])
    );
  end

  // Carry the picked line's attributes beside the buffer read
  logic [LMC_AXI_ID_WIDTH-1:0] read_id_s1;
  logic [7:0]                  read_last_beat_s1;
  logic                        read_burst_end_s1;
  lmc_resp_e                   read_resp_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= select_fire_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (select_fire_s0) begin
      read_id_s1       <= tags_data_pick_id;
      read_last_beat_s1 <= tags_data_pick_last_beat;
      read_burst_end_s1 <= tags_data_pick_burst_end;
      read_resp_s1     <= tags_data_pick_resp;
    end
  end

  // Feed the R stage, with zero data on DECERR lines
  logic    insert_valid;
  r_line_t insert_line;

  always_comb begin
    insert_valid = read_valid_s1 || data_tags_bypass_fire;
    if (read_valid_s1) begin
      insert_line.id       = read_id_s1;
      insert_line.last_beat = read_last_beat_s1;
      insert_line.burst_end = read_burst_end_s1;
      insert_line.resp     = read_resp_s1;
      insert_line.data     = (read_resp_s1 == LMC_RESP_DECERR) ? '0 : buffer_read_data_s1;
    end else begin
      insert_line.id       = tags_data_bypass_id;
      insert_line.last_beat = tags_data_bypass_last_beat;
      insert_line.burst_end = tags_data_bypass_burst_end;
      insert_line.resp     = bypass_resp_s0;
      insert_line.data     = bypass_early_s0 ? slot_host_early_cpl.data : slot_all_cpl.data;
    end
  end

  // Queue lines behind the R register
  // A bypass never queues, because it fires only into a free R register with
  // the queue empty. The tail line is free whenever a buffer line arrives.
  r_line_t [SKID-1:0] skid_line_q;
  logic               skid_head_q;
  logic               skid_tail_q;
  logic               r_free;
  logic               skid_pop;
  logic               skid_push;
  logic               r_load;
  r_line_t            r_load_line;

  assign r_free      = !axi_rvalid || r_finishing;
  assign skid_pop    = r_free && (skid_count_q != '0);
  assign skid_push   = read_valid_s1 && !(r_free && (skid_count_q == '0));
  assign r_load      = r_free && ((skid_count_q != '0) || insert_valid);
  assign r_load_line = (skid_count_q != '0) ? skid_line_q[skid_head_q] : insert_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_count_q <= '0;
      skid_head_q  <= 1'b0;
      skid_tail_q  <= 1'b0;
    end else begin
      skid_count_q <= skid_count_q + 2'(skid_push) - 2'(skid_pop);
      if (skid_pop) begin
        skid_head_q <= !skid_head_q;
      end
      if (skid_push) begin
        skid_tail_q <= !skid_tail_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) begin
      skid_line_q[skid_tail_q] <= insert_line;
    end
  end

  // Send one beat per handshake from the same line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rvalid     <= 1'b0;
      axi_rlast      <= 1'b0;
      r_beats_left_q <= '0;
      r_burst_end_q  <= 1'b0;
    end else if (r_load) begin
      axi_rvalid     <= 1'b1;
      axi_rlast      <= r_load_line.burst_end && (r_load_line.last_beat == 8'd0);
      r_beats_left_q <= r_load_line.last_beat;
      r_burst_end_q  <= r_load_line.burst_end;
    end else if (r_free) begin
      axi_rvalid <= 1'b0;
      axi_rlast  <= 1'b0;
    end else if (axi_rvalid && axi_rready) begin
      axi_rlast      <= r_burst_end_q && (r_beats_left_q == 8'd1);
      r_beats_left_q <= r_beats_left_q - 8'd1;
    end
  end

  // Load the line whenever the R register is free, and let the valid flag decide
  always_ff @(posedge clk) begin
    if (r_free) begin
      axi_rid   <= r_load_line.id;
      axi_rresp <= r_load_line.resp;
      axi_rdata <= r_load_line.data;
    end
  end

endmodule

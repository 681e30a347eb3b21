// Read forwarding from the write buffer

module lmc_queue_forward
  import lmc_pkg::*;
#(
    parameter  int unsigned RD_ENTRIES = LMC_RD_ENTRIES,
    parameter  int unsigned WR_ENTRIES = LMC_WR_ENTRIES,
    localparam int unsigned RD_IDX_W   = (RD_ENTRIES > 1) ? $clog2(RD_ENTRIES) : 1,
    localparam int unsigned WR_IDX_W   = (WR_ENTRIES > 1) ? $clog2(WR_ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Read entry state
    input logic         [RD_ENTRIES-1:0]                rd_alloc,
    input logic         [RD_ENTRIES-1:0]                rd_fwd,
    input logic         [RD_ENTRIES-1:0]                rd_drop,
    input logic         [RD_ENTRIES-1:0]                rd_src_ready,
    input logic         [RD_ENTRIES-1:0][ WR_IDX_W-1:0] rd_link,
    input lmc_ret_tag_t [RD_ENTRIES-1:0]                rd_tag,
    input logic         [WR_ENTRIES-1:0][LMC_WORDS-1:0] wr_poison,

    // Read port B
    output logic                     portb_request,
    output logic [     WR_IDX_W-1:0] portb_line,
    input  logic                     portb_grant,
    input  logic [LMC_LINE_BITS-1:0] portb_data_m1,

    // Entry retire and pin release
    output logic                retire_valid,
    output logic [RD_IDX_W-1:0] retire_index,
    output logic                unpin_valid,
    output logic [WR_IDX_W-1:0] unpin_index,

    // Poisoned words returned to the host
    output logic                 poison_valid,
    output logic [ WR_IDX_W-1:0] poison_line,
    output logic [LMC_WORDS-1:0] poison_words,

    // Forward output
    output lmc_rd_fwd_t queue_all_fwd,
    input  logic        host_queue_fwd_ready,
    output logic        fwd_busy,
    output logic        fwd_busy_next,
    output logic        fwd_denied
);

  localparam int unsigned DEPTH = 2;

  logic         [RD_ENTRIES-1:0] candidate;
  logic         [RD_ENTRIES-1:0] grant;
  logic                          grant_any;
  logic         [  RD_IDX_W-1:0] grant_index;
  logic                          grant_drop;
  logic         [  WR_IDX_W-1:0] grant_link;
  lmc_ret_tag_t                  grant_tag;
  logic                          credit;
  logic                          start;
  logic                          poison_host;

  logic                          stage_valid_m1;
  logic                          stage_drop_m1;
  lmc_ret_tag_t                  stage_tag_m1;
  logic         [ LMC_WORDS-1:0] stage_poison_m1;

  logic         [     DEPTH-1:0] fifo_valid;
  lmc_rd_fwd_t  [     DEPTH-1:0] fifo_entry;
  logic                          fifo_pop;
  logic         [           1:0] fifo_count;
  logic         [     DEPTH-1:0] fifo_valid_next;

  // Round robin over ready forwards and dropped scrub reads
  assign candidate = rd_alloc & ((rd_fwd & rd_src_ready) | rd_drop);

  lmc_queue_rr_arbiter #(
      .WIDTH(RD_ENTRIES)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (candidate),
      .advance    (start),
      .grant      (grant),
      .grant_valid(grant_any)
  );

  // Select the fields of the one-hot grant by AND-OR
  always_comb begin
    grant_index = RD_IDX_W'(lmc_onehot_index(LMC_SEARCH_W'(grant)));
    grant_drop  = 1'b0;
    grant_link  = '0;
    grant_tag   = '0;
    for (int entry = 0; entry < RD_ENTRIES; entry++) begin
      grant_drop  |= grant[entry] && rd_drop[entry];
      grant_link  |= grant[entry] ? rd_link[entry] : '0;
      grant_tag   |= grant[entry] ? rd_tag[entry] : '0;
    end
  end

  // Keep at most two lines between the read and the output
  assign fifo_count    = 2'(fifo_valid[0]) + 2'(fifo_valid[1]) + 2'(stage_valid_m1);
  assign credit        = (fifo_count < 2'(DEPTH));
  assign portb_request = grant_any && credit && !grant_drop;
  assign portb_line    = grant_link;
  assign start         = grant_any && credit && (grant_drop || portb_grant);
  assign fwd_denied    = portb_request && !portb_grant;

  assign retire_valid  = start;
  assign retire_index  = grant_index;
  assign unpin_valid   = start && !grant_drop;
  assign unpin_index   = grant_link;

  // Report poison on host forwards only
  //
  // Copy reads carry the poison along and scrub drops read no data, so
  // neither logs anything here.
  assign poison_line   = unpin_index;
  assign poison_words  = wr_poison[poison_line];
  assign poison_host   = (grant_tag.kind == LMC_RET_HOST) && (poison_words != '0);
  assign poison_valid  = start && !grant_drop && poison_host;

  // Read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_m1 <= 1'b0;
    end else begin
      stage_valid_m1 <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      stage_drop_m1 <= grant_drop;
      stage_tag_m1 <= grant_tag;
      stage_poison_m1 <= grant_drop ? '0 : poison_words;
    end
  end

  // Output queue, head in slot 0
  assign fifo_pop = fifo_valid[0] &&
                    ((fifo_entry[0].tag.kind != LMC_RET_HOST) || host_queue_fwd_ready);

  always_comb begin
    fifo_valid_next = fifo_valid;
    if (fifo_pop) begin
      fifo_valid_next = {1'b0, fifo_valid[DEPTH-1:1]};
    end
    if (stage_valid_m1) begin
      if (!fifo_valid_next[0]) begin
        fifo_valid_next[0] = 1'b1;
      end else begin
        fifo_valid_next[1] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_valid <= '0;
    end else begin
      fifo_valid <= fifo_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    lmc_rd_fwd_t incoming;
    incoming.valid = 1'b1;
    incoming.tag    = stage_tag_m1;
    incoming.resp   = (stage_poison_m1 != '0) ? LMC_RESP_SLVERR : LMC_RESP_OKAY;
    incoming.poison = stage_poison_m1;
    incoming.data   = stage_drop_m1 ? '0 : portb_data_m1;
    if (fifo_pop) begin
      fifo_entry[0] <= fifo_entry[1];
    end
    if (stage_valid_m1) begin
      if ((fifo_pop && !fifo_valid[1]) || (!fifo_pop && !fifo_valid[0])) begin
        fifo_entry[0] <= incoming;
      end else begin
        fifo_entry[1] <= incoming;
      end
    end
  end

  always_comb begin
    queue_all_fwd       = fifo_entry[0];
    queue_all_fwd.valid = fifo_valid[0];
  end

  assign fwd_busy      = (fifo_valid != '0) || stage_valid_m1;
  assign fwd_busy_next = (fifo_valid_next != '0) || start;

endmodule

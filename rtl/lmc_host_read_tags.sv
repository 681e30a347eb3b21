// Read tags and per-ID return order

module lmc_host_read_tags
  import lmc_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        split_tags_alloc,
  input  logic [LMC_AXI_ID_WIDTH-1:0] split_tags_id,
  input  logic [7:0]                  split_tags_last_beat,
  input  logic                        split_tags_burst_end,
  input  logic                        split_tags_decerr,
  output logic                        tags_split_available,
  output logic [LMC_TAG_IDX_W-1:0]    tags_split_tag,
  input  logic                        data_tags_complete,
  input  logic [LMC_TAG_IDX_W-1:0]    data_tags_complete_tag,
  input  lmc_resp_e                   data_tags_complete_resp,
  input  logic                        data_tags_select_enable,
  output logic                        tags_data_pick_valid,
  output logic [LMC_TAG_IDX_W-1:0]    tags_data_pick_tag,
  output logic [LMC_AXI_ID_WIDTH-1:0] tags_data_pick_id,
  output logic [7:0]                  tags_data_pick_last_beat,
  output logic                        tags_data_pick_burst_end,
  output lmc_resp_e                   tags_data_pick_resp,
  input  logic                        slot_host_early_next_valid,
  input  lmc_ret_tag_t                slot_host_early_next_tag,
  output logic                        tags_data_bypass_head,
  output logic [LMC_AXI_ID_WIDTH-1:0] tags_data_bypass_id,
  output logic [7:0]                  tags_data_bypass_last_beat,
  output logic                        tags_data_bypass_burst_end,
  input  logic                        data_tags_bypass_fire
);

  localparam int unsigned TAGS = LMC_HOST_READS;

  // Tag state, tags free from the pick onwards
  logic [TAGS-1:0]                        free_q;
  logic [TAGS-1:0]                        done_q;
  logic [TAGS-1:0]                        head_q;
  logic [TAGS-1:0]                        next_valid_q;
  logic [TAGS-1:0][LMC_TAG_IDX_W-1:0]     next_tag_q;
  logic [TAGS-1:0][LMC_AXI_ID_WIDTH-1:0]  id_q;
  logic [TAGS-1:0][7:0]                   last_beat_q;
  logic [TAGS-1:0]                        burst_end_q;
  lmc_resp_e [TAGS-1:0]                   resp_q;

  // Newest tag of its ID, kept per tag so that a new access needs one ID compare
  logic [TAGS-1:0]                        tail_q;

  // Hand out the lowest free tag
  assign tags_split_tag = LMC_TAG_IDX_W'(lmc_onehot_index(lmc_lowest_one(LMC_SEARCH_W'(free_q))));

  assign tags_split_available = |free_q;

  // Round-robin pick among heads whose data is in the buffer
  logic [TAGS-1:0]          eligible;
  logic [TAGS-1:0]          eligible_upper;
  logic [TAGS-1:0]          grant_upper;
  logic [TAGS-1:0]          grant_any;
  logic [TAGS-1:0]          pick_grant;
  logic [LMC_TAG_IDX_W-1:0] pick_pointer_q;

  assign eligible = head_q & done_q;

  always_comb begin
    for (int unsigned index = 0; index < TAGS; index++) begin
      eligible_upper[index] = eligible[index] && (index >= 32'(pick_pointer_q));
    end
  end

  // Keep the lowest eligible tag at or above the pointer, else the lowest one
  assign grant_upper = TAGS'(lmc_lowest_one(LMC_SEARCH_W'(eligible_upper)));
  assign grant_any   = TAGS'(lmc_lowest_one(LMC_SEARCH_W'(eligible)));
  assign pick_grant  = (|eligible_upper) ? grant_upper : grant_any;

  // Select the fields of the one-hot grant
  logic                        pick_next_valid;
  logic [LMC_TAG_IDX_W-1:0]    pick_next_tag;
  logic [LMC_AXI_ID_WIDTH-1:0] pick_id;
  logic [7:0]                  pick_last_beat;
  logic                        pick_burst_end;
  logic [1:0]                  pick_resp;

  assign tags_data_pick_tag = LMC_TAG_IDX_W'(lmc_onehot_index(LMC_SEARCH_W'(pick_grant)));

  always_comb begin
    pick_next_valid = 1'b0;
    pick_next_tag   = '0;
    pick_id         = '0;
    pick_last_beat  = '0;
    pick_burst_end  = 1'b0;
    pick_resp       = '0;
    for (int index = 0; index < TAGS; index++) begin
      if (pick_grant[index]) begin
        pick_next_valid |= next_valid_q[index];
        pick_next_tag |= next_tag_q[index];
        pick_id |= id_q[index];
        pick_last_beat |= last_beat_q[index];
        pick_burst_end |= burst_end_q[index];
        pick_resp |= resp_q[index];
      end
    end
  end

  assign tags_data_pick_valid     = |eligible;
  assign tags_data_pick_id        = pick_id;
  assign tags_data_pick_last_beat = pick_last_beat;
  assign tags_data_pick_burst_end = pick_burst_end;
  assign tags_data_pick_resp      = lmc_resp_e'(pick_resp);

  // Retire a tag when its line leaves for the R channel
  logic select_fire;

  assign select_fire = tags_data_pick_valid && data_tags_select_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_pointer_q <= '0;
    end else if (select_fire) begin
      pick_pointer_q <= tags_data_pick_tag + LMC_TAG_IDX_W'(1);
    end
  end

  // Decode the retiring tag and its successor with the bypass fire last
  // The bypass fire settles late in the cycle, so both candidates are looked
  // up in parallel and the fire only selects.
  logic [LMC_TAG_IDX_W-1:0] bypass_tag;
  logic                     bypass_next_valid;
  logic [LMC_TAG_IDX_W-1:0] bypass_next_tag;
  logic [TAGS-1:0]          bypass_hit;
  logic [TAGS-1:0]          retire_hit;
  logic [TAGS-1:0]          promote_hit;

  assign bypass_next_valid = next_valid_q[bypass_tag];
  assign bypass_next_tag   = next_tag_q[bypass_tag];

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_retire
    assign bypass_hit[tag]  = bypass_tag == LMC_TAG_IDX_W'(tag);
    assign retire_hit[tag]  = data_tags_bypass_fire ? bypass_hit[tag]
                              : (select_fire && pick_grant[tag]);
    assign promote_hit[tag] = data_tags_bypass_fire
                              ? (bypass_next_valid && (bypass_next_tag == LMC_TAG_IDX_W'(tag)))
                              : (select_fire && pick_next_valid
                                 && (pick_next_tag == LMC_TAG_IDX_W'(tag)));
  end

  // Register the bypass candidates a cycle ahead
  //
  // The slot engine names the early completion of the next cycle, and the same
  // line completes again on slot_all_cpl in the cycle after. Its head flag is
  // registered as it will be after this cycle's retire, so the read data sees
  // only flops. The repeated completion is the candidate whenever the early
  // one was not bypassed.
  typedef struct packed {
    logic [LMC_TAG_IDX_W-1:0]    tag;
    logic                        head;
    logic [LMC_AXI_ID_WIDTH-1:0] id;
    logic [7:0]                  last_beat;
    logic                        burst_end;
  } bypass_cand_t;

  logic                        ahead_load;
  logic [LMC_TAG_IDX_W-1:0]    ahead_tag;
  logic                        early_valid_q;
  logic                        repeat_valid_q;
  bypass_cand_t                ahead_cand;
  bypass_cand_t                early_q;
  bypass_cand_t                early_now;
  bypass_cand_t                repeat_q;
  bypass_cand_t                bypass_cand;
  logic                        ahead_promote;
  logic                        early_promote;

  assign ahead_load = slot_host_early_next_valid && (slot_host_early_next_tag.kind == LMC_RET_HOST);

  // Promote the two candidates by compares, without the 64-way decode
  assign ahead_tag     = slot_host_early_next_tag.index;
  assign ahead_promote = data_tags_bypass_fire
                         ? (bypass_next_valid && (bypass_next_tag == ahead_tag))
                         : (select_fire && pick_next_valid && (pick_next_tag == ahead_tag));
  assign early_promote = data_tags_bypass_fire
                         ? (bypass_next_valid && (bypass_next_tag == early_q.tag))
                         : (select_fire && pick_next_valid && (pick_next_tag == early_q.tag));

  // Gather the candidate of the named tag, and the early one with its promotion
  always_comb begin
    ahead_cand.tag       = ahead_tag;
    ahead_cand.head      = head_q[ahead_tag] || ahead_promote;
    ahead_cand.id        = id_q[ahead_tag];
    ahead_cand.last_beat = last_beat_q[ahead_tag];
    ahead_cand.burst_end = burst_end_q[ahead_tag];
    early_now            = early_q;
    early_now.head       = early_q.head || early_promote;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_valid_q  <= 1'b0;
      repeat_valid_q <= 1'b0;
    end else begin
      early_valid_q  <= ahead_load;
      repeat_valid_q <= early_valid_q && !(data_tags_bypass_fire && !repeat_valid_q);
    end
  end

  always_ff @(posedge clk) begin
    if (ahead_load) begin
      early_q <= ahead_cand;
    end
  end

  always_ff @(posedge clk) begin
    if (early_valid_q) begin
      repeat_q <= early_now;
    end
  end

  assign bypass_cand                = repeat_valid_q ? repeat_q : early_q;
  assign bypass_tag                 = bypass_cand.tag;
  assign tags_data_bypass_head      = bypass_cand.head;
  assign tags_data_bypass_id        = bypass_cand.id;
  assign tags_data_bypass_last_beat = bypass_cand.last_beat;
  assign tags_data_bypass_burst_end = bypass_cand.burst_end;

  // Link a new tag behind the newest one of its ID, unless that one retires now
  // An ID has at most one tail, so whether the tail retires reduces to two
  // lookups that do not wait for the bypass fire.
  logic [TAGS-1:0] tail_match;
  logic [TAGS-1:0] link_hit;
  logic            tail_bypass;
  logic            tail_pick;
  logic            tail_retire;
  logic            link_behind;

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_link
    assign tail_match[tag] = tail_q[tag] && (id_q[tag] == split_tags_id);
    assign link_hit[tag]   = split_tags_alloc && tail_match[tag] && !retire_hit[tag];
  end

  assign tail_bypass = |(tail_match & bypass_hit);
  assign tail_pick   = |(tail_match & pick_grant);
  assign tail_retire = data_tags_bypass_fire ? tail_bypass : (select_fire && tail_pick);
  assign link_behind = split_tags_alloc && (|tail_match) && !tail_retire;

  // Update every tag
  for (genvar tag = 0; tag < TAGS; tag++) begin : g_tag
    logic alloc_here;
    logic retire_here;
    logic complete_here;
    logic promote_here;
    logic link_here;

    assign alloc_here    = split_tags_alloc && (tags_split_tag == LMC_TAG_IDX_W'(tag));
    assign retire_here   = retire_hit[tag];
    assign complete_here = data_tags_complete
                           && (data_tags_complete_tag == LMC_TAG_IDX_W'(tag));
    assign promote_here  = promote_hit[tag];
    assign link_here     = link_hit[tag];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_q[tag] <= 1'b1;
      end else if (alloc_here) begin
        free_q[tag] <= 1'b0;
      end else if (retire_here) begin
        free_q[tag] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_q[tag] <= 1'b0;
        resp_q[tag] <= LMC_RESP_OKAY;
      end else if (alloc_here) begin
        done_q[tag] <= split_tags_decerr;
        resp_q[tag] <= split_tags_decerr ? LMC_RESP_DECERR : LMC_RESP_OKAY;
      end else if (complete_here) begin
        done_q[tag] <= 1'b1;
        resp_q[tag] <= data_tags_complete_resp;
      end else if (retire_here) begin
        done_q[tag] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[tag] <= 1'b0;
      end else if (alloc_here) begin
        head_q[tag] <= !link_behind;
      end else if (retire_here) begin
        head_q[tag] <= 1'b0;
      end else if (promote_here) begin
        head_q[tag] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        next_valid_q[tag] <= 1'b0;
      end else if (alloc_here || retire_here) begin
        next_valid_q[tag] <= 1'b0;
      end else if (link_here) begin
        next_valid_q[tag] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_q[tag] <= 1'b0;
      end else if (alloc_here) begin
        tail_q[tag] <= 1'b1;
      end else if (retire_here || link_here) begin
        tail_q[tag] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (link_here) begin
        next_tag_q[tag] <= tags_split_tag;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_here) begin
        id_q[tag]        <= split_tags_id;
        last_beat_q[tag] <= split_tags_last_beat;
        burst_end_q[tag] <= split_tags_burst_end;
      end
    end
  end

endmodule

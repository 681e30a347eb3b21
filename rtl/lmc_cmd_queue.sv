// Command queues and write data buffer

module lmc_cmd_queue
  import lmc_pkg::*;
#(
    parameter int unsigned RD_ENTRIES = LMC_RD_ENTRIES,
    parameter int unsigned WR_ENTRIES = LMC_WR_ENTRIES,
    localparam int unsigned RD_IDX_W = (RD_ENTRIES > 1) ? $clog2(RD_ENTRIES) : 1,
    localparam int unsigned WR_IDX_W = (WR_ENTRIES > 1) ? $clog2(WR_ENTRIES) : 1
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the organization and the age cap are read here
    input  lmc_cfg_t                                           cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  lmc_req_t                                           map_queue_req,
    input  logic                                               map_queue_valid,
    output logic                                               queue_map_rd_ready,
    output logic                                               queue_map_wr_ready,
    output logic                                               queue_host_wr_ack,
    output lmc_rd_fwd_t                                        queue_all_fwd,
    input  logic                                               host_queue_fwd_ready,
    output lmc_sched_ent_t [   RD_ENTRIES-1:0]                 queue_sched_rd_ent,
    output lmc_sched_ent_t [   WR_ENTRIES-1:0]                 queue_sched_wr_ent,
    output logic           [   RD_ENTRIES-1:0]                 queue_sched_rd_due,
    output logic           [   WR_ENTRIES-1:0]                 queue_sched_wr_due,
    output logic           [   RD_ENTRIES-1:0][RD_ENTRIES-1:0] queue_sched_rd_older,
    output logic           [   WR_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_wr_older,
    output logic           [   RD_ENTRIES-1:0][RD_ENTRIES-1:0] queue_sched_rd_same,
    output logic           [   WR_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_wr_same,
    output logic           [   RD_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_rw_same,
    output logic           [              6:0]                 queue_sched_rd_count,
    output logic           [              6:0]                 queue_sched_wr_count,
    output logic           [     RD_IDX_W-1:0]                 queue_sched_rd_free,
    input  logic           [   WR_ENTRIES-1:0]                 sched_queue_wr_closed,
    input  lmc_pick_t                                          sched_queue_pick,
    input  lmc_cmd_issue_t                                     sched_all_cmd,
    input  logic           [LMC_BANKS_MAX-1:0]                 bank_all_open,
    input  logic           [LMC_BANKS_MAX-1:0][ LMC_ROW_W-1:0] bank_all_open_row,
    output lmc_wr_line_t                                       queue_slot_wline,
    output logic                                               queue_slot_rtag_valid,
    output lmc_ret_tag_t                                       queue_slot_rtag,
    input  lmc_rd_cpl_t                                        slot_all_cpl,
    output logic                                               queue_seq_empty,
    output lmc_err_event_t                                     queue_regs_err,
    output logic           [              6:0]                 queue_regs_rd_count,
    output logic           [              6:0]                 queue_regs_wr_count
);

  localparam int unsigned COUNT_W = $clog2(RD_ENTRIES + 1);
  localparam int unsigned FILL_LINES = 4;
  localparam int unsigned HOLD_W = $clog2(FILL_LINES);
  localparam int unsigned BYTES_PER_WORD = LMC_AXI_STRB_WIDTH / LMC_WORDS;
  localparam int unsigned WAR_LEAVES = 1 << RD_IDX_W;

  // Enqueue stage
  logic                                                            rd_ready_q;
  logic                                                            wr_ready_q;
  logic                                                            rd_ready_next;
  logic                                                            wr_ready_next;
  logic                                                            req_is_read;
  logic                                                            accept;
  logic                                                            mirror_valid_q;
  logic                                                            mirror_go;
  logic                                                            mirror_valid_next;
  lmc_req_t                                                        mirror_req_q;
  logic                                                            enq_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The block address and mirror row are not needed past the mirror register
  lmc_req_t                                                        enq_req;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                            enq_is_read;
  logic                                                            enq_is_write;
  logic                                                            enq_is_scrub_rd;
  logic                                                            enq_is_scrub_wb;
  logic           [         LMC_WORDS-1:0]                         enq_word_any;
  logic           [         LMC_WORDS-1:0]                         enq_word_full;
  logic                                                            enq_partial;
  logic           [    LMC_BANK_IDX_W-1:0]                         enq_bank;
  lmc_row_state_e                                                  enq_row_state;

  // Scrub write-back watch
  logic                                                            watch_valid_q;
  logic                                                            watch_dirty_q;
  lmc_dram_addr_t                                                  watch_addr_q;

  // Read entries
  logic           [        RD_ENTRIES-1:0]                         rd_line_eq;
  logic                                                            rd_free_valid_next;
  logic           [        RD_ENTRIES-1:0]                         rd_alloc;
  logic           [        RD_ENTRIES-1:0]                         rd_fwd;
  logic           [        RD_ENTRIES-1:0]                         rd_drop;
  logic           [        RD_ENTRIES-1:0]                         rd_picked;
  logic           [        RD_ENTRIES-1:0]                         rd_war;
  logic           [        RD_ENTRIES-1:0]                         rd_src_ready;
  logic           [        RD_ENTRIES-1:0][          WR_IDX_W-1:0] rd_link;
  lmc_ret_tag_t   [        RD_ENTRIES-1:0]                         rd_tag;
  logic           [        RD_ENTRIES-1:0]                         rd_dram;
  logic           [        RD_ENTRIES-1:0]                         rd_match;
  logic                                                            rd_alloc_valid;
  logic                                                            rd_alloc_fwd;
  logic                                                            rd_alloc_drop;
  logic                                                            rd_alloc_src_ready;
  logic           [        RD_ENTRIES-1:0]                         war_set;

  // Write entries
  logic           [        WR_ENTRIES-1:0]                         wr_line_eq;
  logic           [          WR_IDX_W-1:0]                         wr_first_free_index;
  logic                                                            wr_free_valid;
  logic                                                            wr_free_valid_next;
  logic           [        WR_ENTRIES-1:0]                         wr_alloc;
  logic           [        WR_ENTRIES-1:0]                         wr_picked;
  logic           [        WR_ENTRIES-1:0]                         wr_issued;
  logic           [        WR_ENTRIES-1:0]                         wr_newest;
  logic           [        WR_ENTRIES-1:0]                         wr_closed;
  logic           [        WR_ENTRIES-1:0]                         wr_waw;
  logic           [        WR_ENTRIES-1:0][          WR_IDX_W-1:0] wr_waw_index;
  logic           [        WR_ENTRIES-1:0]                         wr_waw_ready;
  logic           [        WR_ENTRIES-1:0]                         wr_filled;
  logic           [        WR_ENTRIES-1:0]                         wr_complete;
  logic           [        WR_ENTRIES-1:0]                         wr_needs_fill;
  logic           [        WR_ENTRIES-1:0][LMC_AXI_STRB_WIDTH-1:0] wr_strb;
  logic           [        WR_ENTRIES-1:0][         LMC_WORDS-1:0] wr_written;
  logic           [        WR_ENTRIES-1:0][         LMC_WORDS-1:0] wr_full;
  logic           [        WR_ENTRIES-1:0][         LMC_WORDS-1:0] wr_poison;
  lmc_dram_addr_t [        WR_ENTRIES-1:0]                         wr_addr;
  // verilator lint_off UNUSEDSIGNAL
  // Free entries, pins, counters, busy flags and buffer write stages are read
  // by the bound checker
  logic           [        RD_ENTRIES-1:0]                         rd_first_free;
  logic                                                            rd_free_valid;
  logic           [        WR_ENTRIES-1:0]                         wr_first_free;
  logic                                                            hold_busy;
  logic                                                            fwd_busy;
  logic           [        WR_ENTRIES-1:0]                         wr_pinned;
  logic           [        WR_ENTRIES-1:0][           COUNT_W-1:0] wr_pin_count;
  logic           [        WR_ENTRIES-1:0][           COUNT_W-1:0] wr_war_count;
  logic                                                            enq_write_m1;
  logic                                                            fill_write_m1;
  // verilator lint_on UNUSEDSIGNAL
  logic           [        WR_ENTRIES-1:0]                         wr_live;
  logic           [        WR_ENTRIES-1:0]                         wr_match;
  logic           [        WR_ENTRIES-1:0]                         wr_match_newest;
  logic           [        WR_ENTRIES-1:0]                         wr_open;
  logic           [          WR_IDX_W-1:0]                         wr_newest_index;
  logic                                                            wr_newest_complete;
  logic                                                            enq_wr_drop;
  logic                                                            enq_wr_merge;
  logic                                                            wr_alloc_valid;
  logic                                                            wr_alloc_waw;
  logic           [           COUNT_W-1:0]                         wr_alloc_war_count;
  logic                                                            wr_alloc_war_any;
  logic           [    2*WAR_LEAVES-2:0][           COUNT_W-1:0] war_sum;
  logic           [        WR_ENTRIES-1:0]                         pin_claim;
  logic           [        WR_ENTRIES-1:0]                         wr_supersede;
  logic           [LMC_AXI_STRB_WIDTH-1:0]                         merge_keep;
  logic           [         LMC_WORDS-1:0]                         merge_rmw;

  // Fill holding lines
  logic           [        WR_ENTRIES-1:0]                         entry_hold;
  logic           [        WR_ENTRIES-1:0]                         entry_fill_ready;
  logic           [        WR_ENTRIES-1:0][            HOLD_W-1:0] entry_line;
  logic                                                            copy_request;
  logic           [          WR_IDX_W-1:0]                         copy_source;
  logic           [          WR_IDX_W-1:0]                         copy_owner;
  logic                                                            copy_grant;
  logic                                                            merge_request;
  logic                                                            merge_grant;
  logic                                                            fill_write_valid;
  logic           [          WR_IDX_W-1:0]                         fill_write_line;
  logic           [         LMC_WORDS-1:0]                         fill_write_words;
  logic           [LMC_AXI_STRB_WIDTH-1:0]                         fill_write_keep;
  logic           [     LMC_LINE_BITS-1:0]                         fill_data_m1;
  logic                                                            fill_done_valid;
  logic           [          WR_IDX_W-1:0]                         fill_done_index;
  logic           [         LMC_WORDS-1:0]                         fill_done_bad;
  logic                                                            fwd_poison_valid;
  logic           [          WR_IDX_W-1:0]                         fwd_poison_line;
  logic           [         LMC_WORDS-1:0]                         fwd_poison_words;
  logic                                                            hold_busy_next;
  logic                                                            merge_pending_next;

  // Forwarding
  logic                                                            fwd_request;
  logic           [          WR_IDX_W-1:0]                         fwd_line;
  logic                                                            fwd_grant;
  logic                                                            fwd_retire_valid;
  logic           [          RD_IDX_W-1:0]                         fwd_retire_index;
  logic                                                            unpin_valid;
  logic           [          WR_IDX_W-1:0]                         unpin_index;
  logic                                                            fwd_busy_next;
  logic                                                            fwd_denied;

  // Data buffer ports
  logic                                                            enq_write_valid;
  logic           [          WR_IDX_W-1:0]                         enq_write_line;
  logic                                                            enq_rmw_read;
  logic                                                            portb_read_valid;
  logic           [          WR_IDX_W-1:0]                         portb_read_line;
  logic           [     LMC_LINE_BITS-1:0]                         portb_data_m1;
  logic           [     LMC_LINE_BITS-1:0]                         issue_data_m1;

  // Pick and issue
  logic                                                            pick_rd;
  logic                                                            pick_wr;
  logic                                                            pick_fill;
  logic                                                            issue_rd;
  logic                                                            issue_wr;
  logic                                                            issue_fill;
  logic           [          WR_IDX_W-1:0]                         issue_index;
  logic                                                            wline_valid_q;
  logic           [         LMC_WORDS-1:0]                         wline_mask_q;
  logic           [         LMC_WORDS-1:0]                         wline_poison_q;
  logic                                                            port_stall;
  logic                                                            merged_q;
  logic                                                            pick_wr_newest;
  logic                                                            issue_wr_newest;
  logic           [                  11:0]                         age_cap_q;
  logic           [                  11:0]                         enq_age;
  logic                                                            enq_past_cap;
  logic                                                            enq_due;
  logic           [          RD_IDX_W-1:0]                         issue_rd_index;
  logic                                                            war_end_valid_q;
  logic           [          WR_IDX_W-1:0]                         war_end_index_q;
  logic           [                   6:0]                         rd_count_q;
  logic           [                   6:0]                         wr_count_q;
  logic           [                   6:0]                         rd_count_next;
  logic           [                   6:0]                         wr_count_next;
  logic                                                            wr_issue_free;
  logic                                                            wr_late_free;
  logic                                                            empty_next;

  // Check the shared entry and count fields against the queue sizes
  if ((RD_IDX_W > $bits(sched_queue_pick.entry)) || (WR_IDX_W > $bits(sched_queue_pick.entry)) ||
      (RD_IDX_W > $bits(sched_all_cmd.col_entry)) || (WR_IDX_W > $bits(sched_all_cmd.col_entry)) ||
      (COUNT_W > $bits(queue_sched_rd_count)) || ($clog2(WR_ENTRIES + 1) > $bits(queue_sched_wr_count)))
  begin : g_field_check
    $error("lmc_cmd_queue: %0d read and %0d write entries do not fit the %0d-bit entry fields",
           RD_ENTRIES, WR_ENTRIES, $bits(sched_queue_pick.entry));
  end

  // Take the mirror half ahead of new requests, once a write entry is free
  assign req_is_read = (map_queue_req.kind == LMC_REQ_HOST_RD) ||
                       (map_queue_req.kind == LMC_REQ_SCRUB_RD) ||
                       (map_queue_req.kind == LMC_REQ_COPY_RD);
  assign accept = map_queue_valid && (req_is_read ? rd_ready_q : wr_ready_q);
  assign mirror_go = mirror_valid_q && wr_free_valid;
  assign enq_valid = accept || mirror_go;
  assign enq_req = mirror_go ? mirror_req_q : map_queue_req;

  assign enq_is_read     = (enq_req.kind == LMC_REQ_HOST_RD) || (enq_req.kind == LMC_REQ_SCRUB_RD) ||
                           (enq_req.kind == LMC_REQ_COPY_RD);
  assign enq_is_write    = (enq_req.kind == LMC_REQ_HOST_WR) || (enq_req.kind == LMC_REQ_SCRUB_WB) ||
                           (enq_req.kind == LMC_REQ_COPY_WR);
  assign enq_is_scrub_rd = (enq_req.kind == LMC_REQ_SCRUB_RD);
  assign enq_is_scrub_wb = (enq_req.kind == LMC_REQ_SCRUB_WB);

  always_comb begin
    for (int word = 0; word < LMC_WORDS; word++) begin
      enq_word_any[word]  = |enq_req.strb[word*BYTES_PER_WORD+:BYTES_PER_WORD];
      enq_word_full[word] = &enq_req.strb[word*BYTES_PER_WORD+:BYTES_PER_WORD];
    end
  end

  assign enq_partial = ((enq_word_any & ~enq_word_full) != '0);

  // Row state of a new entry against the open-row table
  assign enq_bank = lmc_bank_index(
      merged_q ? '0 : enq_req.addr.layer, {enq_req.addr.bank_group, enq_req.addr.bank}
  );

  always_comb begin
    if (!bank_all_open[enq_bank]) begin
      enq_row_state = LMC_ROWST_CLOSED;
    end else if (bank_all_open_row[enq_bank] == enq_req.addr.row) begin
      enq_row_state = LMC_ROWST_HIT;
    end else begin
      enq_row_state = LMC_ROWST_CONFLICT;
    end
  end

  // Match the request against both queues
  assign wr_live         = wr_alloc & ~wr_issued;
  assign wr_match        = wr_line_eq & wr_live;
  assign wr_match_newest = wr_match & wr_newest;
  assign wr_open         = wr_match_newest & ~wr_picked & ~wr_closed & ~sched_queue_wr_closed;
  assign rd_dram         = rd_alloc & ~rd_fwd & ~rd_drop & ~rd_picked;
  assign rd_match        = rd_line_eq & rd_dram;

  // Encode the newest match, which is one-hot or empty
  always_comb begin
    wr_newest_index = '0;
    for (int entry = 0; entry < WR_ENTRIES; entry++) begin
      wr_newest_index |= wr_match_newest[entry] ? WR_IDX_W'(entry) : '0;
    end
  end

  assign wr_newest_complete = wr_complete[wr_newest_index] ||
                              (fill_done_valid && (fill_done_index == wr_newest_index));

  // A read forwards from the newest entry of its line. When that entry is
  // selected in this cycle or the last, its write issues before the read can
  // and the read goes to DRAM behind it instead. A scrub read that meets a
  // write entry is dropped.
  //
  // The pick is compared with the encoded match rather than used to index it,
  // and only the pin count and the read entry's flags wait for that compare.
  // The claimed entry closes and leaves the view whether or not it is picked,
  // because a picked entry does both anyway.
  assign pick_wr_newest = pick_wr && (sched_queue_pick.entry[WR_IDX_W-1:0] == wr_newest_index);
  assign rd_alloc_valid = enq_valid && enq_is_read;
  assign rd_alloc_drop = enq_is_scrub_rd && (wr_match != '0);
  assign pin_claim = (rd_alloc_valid && !enq_is_scrub_rd) ? (wr_match_newest & ~wr_picked) : '0;
  assign rd_alloc_fwd = !enq_is_scrub_rd && ((wr_match_newest & ~wr_picked) != '0) &&
                        !pick_wr_newest;
  assign rd_alloc_src_ready = wr_newest_complete;

  // Writes merge into the open entry of their line or take a new entry
  assign enq_wr_drop = enq_is_write &&
                       ((enq_word_any == '0) ||
                        (enq_is_scrub_wb && !(watch_valid_q && !watch_dirty_q &&
                                              (watch_addr_q == enq_req.addr))));
  assign enq_wr_merge = enq_valid && enq_is_write && !enq_wr_drop && (wr_open != '0);
  assign wr_alloc_valid = enq_valid && enq_is_write && !enq_wr_drop && (wr_open == '0);
  assign issue_wr_newest = issue_wr && (issue_index == wr_newest_index);
  assign wr_alloc_waw = (wr_match_newest != '0) && !issue_wr_newest;
  assign wr_supersede = wr_alloc_valid ? wr_match : '0;
  assign war_set = wr_alloc_valid ? (rd_match & ~rd_war) : '0;

  // Sum the reads a new write waits for in a tree. Only the view bit is
  // needed in the enqueue cycle, and it takes the OR of the set instead.
  always_comb begin
    war_sum = '0;
    for (int entry = 0; entry < RD_ENTRIES; entry++) begin
      war_sum[WAR_LEAVES-1+entry] = COUNT_W'(war_set[entry]);
    end
    for (int node = WAR_LEAVES - 2; node >= 0; node--) begin
      war_sum[node] = war_sum[2*node+1] + war_sum[2*node+2];
    end
  end

  assign wr_alloc_war_count = war_sum[0];
  assign wr_alloc_war_any   = ((rd_match & ~rd_war) != '0);

  // Words of a merge that keep stored bytes need the stored word first
  always_comb begin
    merge_keep = '0;
    for (int entry = 0; entry < WR_ENTRIES; entry++) begin
      merge_keep |= wr_match_newest[entry] ?
          (wr_strb[entry] | {LMC_AXI_STRB_WIDTH{wr_filled[entry]}}) : '0;
    end
  end

  always_comb begin
    for (int word = 0; word < LMC_WORDS; word++) begin
      merge_rmw[word] = enq_word_any[word] && !enq_word_full[word] &&
                        ((merge_keep[word*BYTES_PER_WORD+:BYTES_PER_WORD] &
                          ~enq_req.strb[word*BYTES_PER_WORD+:BYTES_PER_WORD]) != '0);
    end
  end

  assign enq_write_valid = enq_wr_merge || wr_alloc_valid;
  assign enq_write_line  = enq_wr_merge ? wr_newest_index : wr_first_free_index;
  // Read the newest entry of the line for every partial write, whether or
  // not it merges, because the merge decision arrives too late for the RAM
  // address. The data is used only for words in merge_rmw.
  assign enq_rmw_read    = enq_valid && enq_is_write && enq_partial;

  // Read port B: merge reads first, then fill merges in cycles without
  // enqueue, then copies into holding lines, then forwards
  assign merge_grant = merge_request && !enq_valid;
  assign copy_grant  = copy_request && !enq_rmw_read && !merge_grant;
  assign fwd_grant   = fwd_request && !enq_rmw_read && !merge_grant && !copy_request;

  always_comb begin
    portb_read_valid = enq_rmw_read || merge_grant || copy_grant || fwd_grant;
    if (enq_rmw_read) begin
      portb_read_line = wr_newest_index;
    end else if (merge_grant) begin
      portb_read_line = fill_write_line;
    end else if (copy_grant) begin
      portb_read_line = copy_source;
    end else begin
      portb_read_line = fwd_line;
    end
  end

  // Mirror half and scrub watch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mirror_valid_q <= 1'b0;
      watch_valid_q  <= 1'b0;
      watch_dirty_q  <= 1'b0;
    end else begin
      mirror_valid_q <= mirror_valid_next;
      if (enq_valid && enq_is_scrub_rd && !rd_alloc_drop) begin
        watch_valid_q <= 1'b1;
        watch_dirty_q <= 1'b0;
      end else if (enq_valid && enq_is_scrub_wb) begin
        watch_valid_q <= 1'b0;
      end else if (enq_valid && enq_is_write && watch_valid_q &&
                   (enq_req.addr == watch_addr_q)) begin
        watch_dirty_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept && map_queue_req.mirror) begin
      mirror_req_q          <= map_queue_req;
      mirror_req_q.addr.row <= map_queue_req.mirror_row;
      mirror_req_q.mirror   <= 1'b0;
    end
    if (enq_valid && enq_is_scrub_rd && !rd_alloc_drop) begin
      watch_addr_q <= enq_req.addr;
    end
  end

  assign mirror_valid_next = (accept && enq_is_write && map_queue_req.mirror) ||
                             (mirror_valid_q && !mirror_go);

  // Register the ready of each direction for the next cycle. A read needs a
  // free read entry and a write a free write entry. Both wait for a pending
  // fill merge or a starved port B user, and a read also skips the cycle in
  // which a mirror half takes the enqueue stage.
  assign port_stall = merge_pending_next || fwd_denied || (copy_request && !copy_grant);
  assign rd_ready_next = rd_free_valid_next && !port_stall &&
                         !(mirror_valid_next && wr_free_valid_next);
  assign wr_ready_next = wr_free_valid_next && !port_stall && !mirror_valid_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ready_q <= 1'b0;
      wr_ready_q <= 1'b0;
    end else begin
      rd_ready_q <= rd_ready_next;
      wr_ready_q <= wr_ready_next;
    end
  end

  assign queue_map_rd_ready = rd_ready_q;
  assign queue_map_wr_ready = wr_ready_q;

  // Decode the pick of this cycle and the command issued in it
  assign pick_rd = sched_queue_pick.valid && (sched_queue_pick.src == LMC_SRC_READ);
  assign pick_wr = sched_queue_pick.valid && (sched_queue_pick.src == LMC_SRC_WRITE);
  assign pick_fill = sched_queue_pick.valid && (sched_queue_pick.src == LMC_SRC_FILL);
  assign issue_rd    = sched_all_cmd.col.valid && !sched_all_cmd.col.write &&
                       (sched_all_cmd.col_src == LMC_SRC_READ);
  assign issue_fill  = sched_all_cmd.col.valid && !sched_all_cmd.col.write &&
                       (sched_all_cmd.col_src == LMC_SRC_FILL);
  assign issue_wr    = sched_all_cmd.col.valid && sched_all_cmd.col.write &&
                       (sched_all_cmd.col_src == LMC_SRC_WRITE);
  assign issue_index = sched_all_cmd.col_entry[WR_IDX_W-1:0];
  assign issue_rd_index = sched_all_cmd.col_entry[RD_IDX_W-1:0];

  // Hold the write-after-read wait that an issued read ends for a cycle
  // before its write entry counts it down. The two lookups by the issued
  // entry would otherwise sit in series with the count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      war_end_valid_q <= 1'b0;
      war_end_index_q <= '0;
    end else begin
      war_end_valid_q <= issue_rd && rd_war[issue_rd_index];
      if (issue_rd) begin
        war_end_index_q <= rd_link[issue_rd_index];
      end
    end
  end

  // Read entries
  // Age window in which a request would pass its cap during an all-bank refresh
  // The window covers the longer refresh and a margin for the pick pipeline, so
  // the scheduler serves such requests before it starts a refresh of their bank.
  logic [11:0] due_window_q;
  logic [11:0] due_window_next;

  assign due_window_next = 12'(cfg.timing[cfg.timing_sel].t_rfcab) + 12'd16;

  // Load the copies when the configuration changes, at INIT.START or a commit.
  // No apply strobe reaches the queue, so each copy is compared with its source.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_window_q <= '0;
    end else if (due_window_next != due_window_q) begin
      due_window_q <= due_window_next;
    end
  end

  // Register the age cap, so that it follows a commit one cycle late
  // together with the due window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_cap_q <= '0;
    end else if (cfg.sched.age_cap != age_cap_q) begin
      age_cap_q <= cfg.sched.age_cap;
    end
  end

  // Start the age of a new entry from the cycles its request has waited
  assign enq_past_cap = (enq_req.waited >= age_cap_q);
  assign enq_age      = enq_past_cap ? '0 : age_cap_q - enq_req.waited;
  assign enq_due      = (enq_age <= due_window_q);

  // Register the organization, which is locked before any traffic
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merged_q <= 1'b0;
    end else begin
      merged_q <= cfg.boot.merged;
    end
  end

  lmc_queue_rd_entries #(
      .RD_ENTRIES(RD_ENTRIES),
      .WR_ENTRIES(WR_ENTRIES)
  ) u_rd_entries (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_merged          (merged_q),
      .alloc_age           (enq_age),
      .alloc_past_cap      (enq_past_cap),
      .alloc_due           (enq_due),
      .enq_addr            (enq_req.addr),
      .rd_line_eq          (rd_line_eq),
      .alloc_valid         (rd_alloc_valid),
      .alloc_fwd           (rd_alloc_fwd),
      .alloc_drop          (rd_alloc_drop),
      .alloc_link          (wr_newest_index),
      .alloc_src_ready     (rd_alloc_src_ready),
      .alloc_tag           (enq_req.tag),
      .alloc_qos_high      (enq_req.qos_high),
      .alloc_row_state     (enq_row_state),
      .rd_first_free       (rd_first_free),
      .rd_free_index       (queue_sched_rd_free),
      .rd_free_valid       (rd_free_valid),
      .rd_free_valid_next  (rd_free_valid_next),
      .war_set             (war_set),
      .war_link            (wr_first_free_index),
      .src_done_valid      (fill_done_valid),
      .src_done_index      (fill_done_index),
      .pick_valid          (pick_rd),
      .pick_fast           (sched_queue_pick.fast),
      .pick_index          (sched_queue_pick.entry[RD_IDX_W-1:0]),
      .issue_valid         (issue_rd),
      .issue_index         (issue_rd_index),
      .fwd_retire_valid    (fwd_retire_valid),
      .fwd_retire_index    (fwd_retire_index),
      .sched_all_cmd       (sched_all_cmd),
      .rd_alloc            (rd_alloc),
      .rd_fwd              (rd_fwd),
      .rd_drop             (rd_drop),
      .rd_picked           (rd_picked),
      .rd_war              (rd_war),
      .rd_src_ready        (rd_src_ready),
      .rd_link             (rd_link),
      .rd_tag              (rd_tag),
      .queue_sched_rd_ent  (queue_sched_rd_ent),
      .queue_sched_rd_due  (queue_sched_rd_due),
      .cfg_due_window      (due_window_q),
      .queue_sched_rd_older(queue_sched_rd_older)
  );

  // Write entries
  lmc_queue_wr_entries #(
      .RD_ENTRIES(RD_ENTRIES),
      .WR_ENTRIES(WR_ENTRIES)
  ) u_wr_entries (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_merged          (merged_q),
      .alloc_age           (enq_age),
      .alloc_past_cap      (enq_past_cap),
      .alloc_due           (enq_due),
      .enq_addr            (enq_req.addr),
      .wr_line_eq          (wr_line_eq),
      .alloc_valid         (wr_alloc_valid),
      .alloc_strb          (enq_req.strb),
      .alloc_poison        (enq_req.poison),
      .alloc_qos_high      (enq_req.qos_high),
      .alloc_row_state     (enq_row_state),
      .alloc_waw           (wr_alloc_waw),
      .alloc_waw_index     (wr_newest_index),
      .alloc_waw_ready     (wr_newest_complete),
      .alloc_war_count     (wr_alloc_war_count),
      .alloc_war_any       (wr_alloc_war_any),
      .alloc_supersede     (wr_supersede),
      .wr_first_free       (wr_first_free),
      .wr_first_free_index (wr_first_free_index),
      .wr_free_valid       (wr_free_valid),
      .wr_free_valid_next  (wr_free_valid_next),
      .sched_closed        (sched_queue_wr_closed),
      .merge_valid         (enq_wr_merge),
      .merge_index         (wr_newest_index),
      .merge_strb          (enq_req.strb),
      .merge_poison        (enq_req.poison),
      .merge_qos_high      (enq_req.qos_high),
      .pin_claim           (pin_claim),
      .pin_dec_valid       (unpin_valid),
      .pin_dec_index       (unpin_index),
      .war_dec_valid       (war_end_valid_q),
      .war_dec_index       (war_end_index_q),
      .fill_done_valid     (fill_done_valid),
      .fill_done_index     (fill_done_index),
      .fill_done_bad       (fill_done_bad),
      .entry_hold          (entry_hold),
      .entry_fill_ready    (entry_fill_ready),
      .copy_start_valid    (copy_grant),
      .copy_start_index    (copy_owner),
      .pick_valid          (pick_wr),
      .pick_fill_valid     (pick_fill),
      .pick_index          (sched_queue_pick.entry[WR_IDX_W-1:0]),
      .issue_valid         (issue_wr),
      .issue_index         (issue_index),
      .sched_all_cmd       (sched_all_cmd),
      .wr_alloc            (wr_alloc),
      .wr_picked           (wr_picked),
      .wr_issued           (wr_issued),
      .wr_newest           (wr_newest),
      .wr_pinned           (wr_pinned),
      .wr_closed           (wr_closed),
      .wr_waw              (wr_waw),
      .wr_waw_index        (wr_waw_index),
      .wr_waw_ready        (wr_waw_ready),
      .wr_filled           (wr_filled),
      .wr_complete         (wr_complete),
      .wr_needs_fill       (wr_needs_fill),
      .wr_strb             (wr_strb),
      .wr_written          (wr_written),
      .wr_full             (wr_full),
      .wr_poison           (wr_poison),
      .wr_addr             (wr_addr),
      .wr_pin_count        (wr_pin_count),
      .wr_war_count        (wr_war_count),
      .queue_sched_wr_ent  (queue_sched_wr_ent),
      .queue_sched_wr_due  (queue_sched_wr_due),
      .cfg_due_window      (due_window_q),
      .queue_sched_wr_older(queue_sched_wr_older)
  );

  // Same-bank relations of the scheduler, beside the age matrices
  logic [RD_ENTRIES-1:0][LMC_BANK_IDX_W-1:0] rd_sched_bank;
  logic [WR_ENTRIES-1:0][LMC_BANK_IDX_W-1:0] wr_sched_bank;
  logic [RD_ENTRIES-1:0]                     rd_bank_load;
  logic [WR_ENTRIES-1:0]                     wr_bank_load;

  assign rd_bank_load = rd_alloc_valid ? rd_first_free : '0;
  assign wr_bank_load = wr_alloc_valid ? wr_first_free : '0;

  always_comb begin
    for (int entry = 0; entry < RD_ENTRIES; entry++) begin
      rd_sched_bank[entry] = queue_sched_rd_ent[entry].bank;
    end
    for (int entry = 0; entry < WR_ENTRIES; entry++) begin
      wr_sched_bank[entry] = queue_sched_wr_ent[entry].bank;
    end
  end

  lmc_queue_bank_matrix #(
      .RD_ENTRIES(RD_ENTRIES),
      .WR_ENTRIES(WR_ENTRIES)
  ) u_bank_matrix (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_alloc_q  (rd_alloc),
      .wr_alloc_q  (wr_alloc),
      .rd_load     (rd_bank_load),
      .wr_load     (wr_bank_load),
      .rd_load_bank(enq_bank),
      .wr_load_bank(enq_bank),
      .rd_bank_q   (rd_sched_bank),
      .wr_bank_q   (wr_sched_bank),
      .rd_same     (queue_sched_rd_same),
      .wr_same     (queue_sched_wr_same),
      .rw_same     (queue_sched_rw_same)
  );

  // Fill holding lines
  lmc_queue_fill #(
      .WR_ENTRIES(WR_ENTRIES),
      .FILL_LINES(FILL_LINES)
  ) u_fill (
      .clk               (clk),
      .rst_n             (rst_n),
      .wr_needs_fill     (wr_needs_fill),
      .wr_waw            (wr_waw),
      .wr_waw_index      (wr_waw_index),
      .wr_waw_ready      (wr_waw_ready),
      .wr_strb           (wr_strb),
      .wr_full           (wr_full),
      .wr_poison         (wr_poison),
      .entry_hold        (entry_hold),
      .entry_fill_ready  (entry_fill_ready),
      .entry_line        (entry_line),
      .pick_valid        (pick_fill),
      .pick_index        (sched_queue_pick.entry[WR_IDX_W-1:0]),
      .slot_all_cpl      (slot_all_cpl),
      .copy_request      (copy_request),
      .copy_source       (copy_source),
      .copy_owner        (copy_owner),
      .copy_grant        (copy_grant),
      .portb_data_m1     (portb_data_m1),
      .merge_request     (merge_request),
      .merge_grant       (merge_grant),
      .fill_write_valid  (fill_write_valid),
      .fill_write_line   (fill_write_line),
      .fill_write_words  (fill_write_words),
      .fill_write_keep   (fill_write_keep),
      .fill_data_m1      (fill_data_m1),
      .fill_done_valid   (fill_done_valid),
      .fill_done_index   (fill_done_index),
      .fill_done_bad     (fill_done_bad),
      .hold_busy         (hold_busy),
      .hold_busy_next    (hold_busy_next),
      .merge_pending_next(merge_pending_next)
  );

  // Forwarding
  lmc_queue_forward #(
      .RD_ENTRIES(RD_ENTRIES),
      .WR_ENTRIES(WR_ENTRIES)
  ) u_forward (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rd_alloc            (rd_alloc),
      .rd_fwd              (rd_fwd),
      .rd_drop             (rd_drop),
      .rd_src_ready        (rd_src_ready),
      .rd_link             (rd_link),
      .rd_tag              (rd_tag),
      .wr_poison           (wr_poison),
      .portb_request       (fwd_request),
      .portb_line          (fwd_line),
      .portb_grant         (fwd_grant),
      .portb_data_m1       (portb_data_m1),
      .retire_valid        (fwd_retire_valid),
      .retire_index        (fwd_retire_index),
      .unpin_valid         (unpin_valid),
      .unpin_index         (unpin_index),
      .queue_all_fwd       (queue_all_fwd),
      .host_queue_fwd_ready(host_queue_fwd_ready),
      .poison_valid        (fwd_poison_valid),
      .poison_line         (fwd_poison_line),
      .poison_words        (fwd_poison_words),
      .fwd_busy            (fwd_busy),
      .fwd_busy_next       (fwd_busy_next),
      .fwd_denied          (fwd_denied)
  );

  // Write data buffer
  lmc_queue_data_buffer #(
      .WR_ENTRIES(WR_ENTRIES)
  ) u_data_buffer (
      .clk             (clk),
      .rst_n           (rst_n),
      .enq_write_valid (enq_write_valid),
      .enq_write_line  (enq_write_line),
      .enq_write_words (enq_word_any),
      .enq_write_rmw   (enq_wr_merge ? merge_rmw : '0),
      .enq_write_strb  (enq_req.strb),
      .enq_write_data  (enq_req.data),
      .fill_write_valid(fill_write_valid),
      .fill_write_line (fill_write_line),
      .fill_write_words(fill_write_words),
      .fill_write_keep (fill_write_keep),
      .fill_data_m1    (fill_data_m1),
      .portb_read_valid(portb_read_valid),
      .portb_read_line (portb_read_line),
      .portb_data_m1   (portb_data_m1),
      .issue_read_valid(issue_wr),
      .issue_read_line (issue_index),
      .issue_data_m1   (issue_data_m1),
      .enq_write_m1    (enq_write_m1),
      .fill_write_m1   (fill_write_m1)
  );

  // Read tags and write lines the cycle after issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_slot_rtag_valid <= 1'b0;
      queue_slot_rtag       <= '0;
      wline_valid_q         <= 1'b0;
      wline_mask_q          <= '0;
      wline_poison_q        <= '0;
    end else begin
      queue_slot_rtag_valid <= issue_rd || issue_fill;
      if (issue_rd) begin
        queue_slot_rtag <= rd_tag[issue_rd_index];
      end else if (issue_fill) begin
        queue_slot_rtag.kind  <= LMC_RET_FILL;
        queue_slot_rtag.index <= LMC_TAG_IDX_W'(entry_line[issue_index]);
      end
      wline_valid_q <= issue_wr;
      if (issue_wr) begin
        wline_mask_q   <= ~wr_written[issue_index];
        wline_poison_q <= wr_poison[issue_index];
      end
    end
  end

  always_comb begin
    queue_slot_wline.valid     = wline_valid_q;
    queue_slot_wline.word_mask = wline_mask_q;
    queue_slot_wline.poison    = wline_poison_q;
    queue_slot_wline.data      = issue_data_m1;
  end

  // Count allocations less every free of the cycle. A write entry frees at
  // its issue unless a forward pins it, and a pinned entry frees late in the
  // cycle after its last pin goes, so two write frees can meet in one cycle.
  assign wr_issue_free = issue_wr && !wr_pinned[issue_index];
  assign wr_late_free  = ((wr_alloc & wr_issued & ~wr_pinned) != '0);
  assign rd_count_next = rd_count_q + 7'(rd_alloc_valid) - 7'(issue_rd) - 7'(fwd_retire_valid);
  assign wr_count_next = wr_count_q + 7'(wr_alloc_valid) - 7'(wr_issue_free) - 7'(wr_late_free);

  // Register the empty flag from the state of the next cycle
  assign empty_next = (rd_count_next == '0) && (wr_count_next == '0) && !mirror_valid_next &&
                      !fwd_busy_next && !hold_busy_next &&
                      !(accept && (map_queue_req.kind == LMC_REQ_HOST_WR)) &&
                      !(issue_rd || issue_fill || issue_wr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count_q <= '0;
      wr_count_q <= '0;
    end else begin
      rd_count_q <= rd_count_next;
      wr_count_q <= wr_count_next;
    end
  end

  assign queue_sched_rd_count = rd_count_q;
  assign queue_sched_wr_count = wr_count_q;
  assign queue_regs_rd_count  = rd_count_q;
  assign queue_regs_wr_count  = wr_count_q;

  // Acknowledge, empty flag and poison log
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_host_wr_ack    <= 1'b0;
      queue_seq_empty      <= 1'b1;
      queue_regs_err       <= '0;
    end else begin
      queue_host_wr_ack    <= accept && (map_queue_req.kind == LMC_REQ_HOST_WR);
      queue_seq_empty      <= empty_next;
      queue_regs_err.valid <= fwd_poison_valid;
      if (fwd_poison_valid) begin
        queue_regs_err.kind  <= LMC_ERR_POISON;
        queue_regs_err.addr  <= wr_addr[fwd_poison_line];
        queue_regs_err.words <= fwd_poison_words;
      end
    end
  end

endmodule

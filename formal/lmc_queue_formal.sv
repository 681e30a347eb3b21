// Queue conservation proof harness

module lmc_queue_formal
  import lmc_pkg::*;
#(
  parameter int unsigned RD_ENTRIES = 2,
  parameter int unsigned WR_ENTRIES = 2
) (
  input logic                                    clk,
  input logic                                    rst_n,
  input lmc_cfg_t                                cfg,
  input lmc_req_t                                map_queue_req,
  input logic                                    map_queue_valid,
  input logic                                    host_queue_fwd_ready,
  input lmc_pick_t                               sched_queue_pick,
  input logic [WR_ENTRIES-1:0]                   sched_queue_wr_closed,
  input lmc_rd_cpl_t                             slot_all_cpl,
  input lmc_ret_tag_t                            watch_tag,
  input logic                                    watch_start
);

  localparam int unsigned RD_IDX_W = (RD_ENTRIES > 1) ? $clog2(RD_ENTRIES) : 1;
  localparam int unsigned WR_IDX_W = (WR_ENTRIES > 1) ? $clog2(WR_ENTRIES) : 1;
  localparam int unsigned FILL_TAGS = 4;
  localparam int unsigned COUNT_W = 4;

  logic                                           queue_map_rd_ready;
  logic                                           queue_map_wr_ready;
  logic                                           queue_map_ready;
  logic [6:0]                                     queue_sched_rd_count;
  logic [RD_IDX_W-1:0]                            queue_sched_rd_free;
  logic                                           queue_host_wr_ack;
  lmc_rd_fwd_t                                    queue_all_fwd;
  lmc_sched_ent_t [RD_ENTRIES-1:0]                queue_sched_rd_ent;
  lmc_sched_ent_t [WR_ENTRIES-1:0]                queue_sched_wr_ent;
  logic [RD_ENTRIES-1:0]                          queue_sched_rd_due;
  logic [WR_ENTRIES-1:0]                          queue_sched_wr_due;
  logic [RD_ENTRIES-1:0][RD_ENTRIES-1:0]          queue_sched_rd_older;
  logic [WR_ENTRIES-1:0][WR_ENTRIES-1:0]          queue_sched_wr_older;
  logic [RD_ENTRIES-1:0][RD_ENTRIES-1:0]          queue_sched_rd_same;
  logic [WR_ENTRIES-1:0][WR_ENTRIES-1:0]          queue_sched_wr_same;
  logic [RD_ENTRIES-1:0][WR_ENTRIES-1:0]          queue_sched_rw_same;
  logic [6:0]                                     queue_sched_wr_count;
  lmc_cmd_issue_t                                 sched_all_cmd;
  lmc_wr_line_t                                   queue_slot_wline;
  logic                                           queue_slot_rtag_valid;
  lmc_ret_tag_t                                   queue_slot_rtag;
  logic                                           queue_seq_empty;
  lmc_err_event_t                                 queue_regs_err;
  logic [6:0]                                     queue_regs_rd_count;
  logic [6:0]                                     queue_regs_wr_count;

  lmc_cmd_queue #(
    .RD_ENTRIES (RD_ENTRIES),
    .WR_ENTRIES (WR_ENTRIES)
  ) dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg                  (cfg),
    .map_queue_req        (map_queue_req),
    .map_queue_valid      (map_queue_valid),
    .queue_map_rd_ready   (queue_map_rd_ready),
    .queue_map_wr_ready   (queue_map_wr_ready),
    .queue_host_wr_ack    (queue_host_wr_ack),
    .queue_all_fwd        (queue_all_fwd),
    .host_queue_fwd_ready (host_queue_fwd_ready),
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
    .sched_queue_wr_closed(sched_queue_wr_closed),
    .sched_queue_pick     (sched_queue_pick),
    .sched_all_cmd        (sched_all_cmd),
    .bank_all_open        ('0),
    .bank_all_open_row    ('0),
    .queue_slot_wline     (queue_slot_wline),
    .queue_slot_rtag_valid(queue_slot_rtag_valid),
    .queue_slot_rtag      (queue_slot_rtag),
    .slot_all_cpl         (slot_all_cpl),
    .queue_seq_empty      (queue_seq_empty),
    .queue_regs_err       (queue_regs_err),
    .queue_regs_rd_count  (queue_regs_rd_count),
    .queue_regs_wr_count  (queue_regs_wr_count)
  );

  // Request classes
  logic req_read;
  logic req_write;
  logic accept;
  logic accept_read;
  logic accept_write;

  assign req_read     = (map_queue_req.kind == LMC_REQ_HOST_RD) || (map_queue_req.kind == LMC_REQ_SCRUB_RD)
                      || (map_queue_req.kind == LMC_REQ_COPY_RD);
  assign req_write    = (map_queue_req.kind == LMC_REQ_HOST_WR) || (map_queue_req.kind == LMC_REQ_SCRUB_WB)
                      || (map_queue_req.kind == LMC_REQ_COPY_WR);
  assign queue_map_ready = req_read ? queue_map_rd_ready : queue_map_wr_ready;
  assign accept       = map_queue_valid && queue_map_ready;
  assign accept_read  = accept && req_read;
  assign accept_write = accept && req_write;

  // Issue the pick of the previous cycle, as the scheduler does
  lmc_pick_t pick_q;
  logic      first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    pick_q  <= rst_n ? sched_queue_pick : '0;
  end

  always_comb begin
    sched_all_cmd           = '0;
    sched_all_cmd.col.valid = pick_q.valid;
    sched_all_cmd.col.write = pick_q.valid && (pick_q.src == LMC_SRC_WRITE);
    sched_all_cmd.col_src   = pick_q.src;
    sched_all_cmd.col_entry = pick_q.entry;
  end

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == !first_q);
  end

  // Configuration and request rules
  //
  // The address space is cut to 16 lines so that requests meet often. Read
  // tags carry the kind of their request, only host and copy writes carry a
  // mirror half, and a request waits unchanged until it is accepted.
  logic         merged_q;
  lmc_req_t     req_q;
  logic         waiting_q;
  lmc_ret_tag_t watch_tag_q;

  always_ff @(posedge clk) begin
    merged_q    <= cfg.boot.merged;
    watch_tag_q <= watch_tag;
    req_q       <= map_queue_req;
    waiting_q   <= rst_n && map_queue_valid && !queue_map_ready;
  end

  always_comb begin
    assume (map_queue_req.addr.layer[LMC_LAYER_W-1:1] == '0);
    assume (map_queue_req.addr.bank_group == '0);
    assume (map_queue_req.addr.bank[LMC_BA_W-1:1] == '0);
    assume (map_queue_req.addr.row[LMC_ROW_W-1:1] == '0);
    assume (map_queue_req.addr.col[LMC_COL_W-1:1] == '0);
    assume (map_queue_req.mirror_row[LMC_ROW_W-1:1] == '0);
    assume (req_read || req_write);
    assume (!map_queue_req.mirror
            || (map_queue_req.kind == LMC_REQ_HOST_WR) || (map_queue_req.kind == LMC_REQ_COPY_WR));
    assume (!(map_queue_req.kind == LMC_REQ_HOST_RD) || (map_queue_req.tag.kind == LMC_RET_HOST));
    assume (!(map_queue_req.kind == LMC_REQ_SCRUB_RD) || (map_queue_req.tag.kind == LMC_RET_SCRUB));
    assume (!(map_queue_req.kind == LMC_REQ_COPY_RD) || (map_queue_req.tag.kind == LMC_RET_COPY));
    assume (watch_tag.kind != LMC_RET_FILL);
    if (!first_q) begin
      assume (cfg.boot.merged == merged_q);
      assume (watch_tag == watch_tag_q);
      if (waiting_q) begin
        assume (map_queue_valid && (map_queue_req == req_q));
      end
    end
  end

  // Scheduler rules
  //
  // A pick names a schedulable entry of its queue, a write or fill pick only
  // an entry of the closed set, and a write entry that still needs its fill
  // only through a fill pick. A fast pick names the free read entry in a
  // cycle in which a read moves into two empty queues.
  logic [WR_IDX_W-1:0] pick_wr_index;
  logic [RD_IDX_W-1:0] pick_rd_index;

  assign pick_wr_index = sched_queue_pick.entry[WR_IDX_W-1:0];
  assign pick_rd_index = sched_queue_pick.entry[RD_IDX_W-1:0];

  always_comb begin
    if (sched_queue_pick.valid) begin
      unique case (sched_queue_pick.src)
        LMC_SRC_READ: begin
          assume (sched_queue_pick.entry < LMC_WR_IDX_W'(RD_ENTRIES));
          if (sched_queue_pick.fast) begin
            assume (accept_read && (queue_sched_rd_count == '0) && (queue_sched_wr_count == '0)
                    && (pick_rd_index == queue_sched_rd_free));
          end else begin
            assume (queue_sched_rd_ent[pick_rd_index].valid);
          end
        end
        LMC_SRC_WRITE: begin
          assume (sched_queue_pick.entry < LMC_WR_IDX_W'(WR_ENTRIES));
          assume (!sched_queue_pick.fast && sched_queue_wr_closed[pick_wr_index]);
          assume (queue_sched_wr_ent[pick_wr_index].valid && !queue_sched_wr_ent[pick_wr_index].fill
                  && !dut.wr_needs_fill[pick_wr_index]);
        end
        LMC_SRC_FILL: begin
          assume (sched_queue_pick.entry < LMC_WR_IDX_W'(WR_ENTRIES));
          assume (!sched_queue_pick.fast && sched_queue_wr_closed[pick_wr_index]);
          assume (queue_sched_wr_ent[pick_wr_index].valid && queue_sched_wr_ent[pick_wr_index].fill);
        end
        default: begin
          assume (1'b0);
        end
      endcase
    end
  end

  // Slot engine rules: fill data returns only for a fill read in flight
  logic [FILL_TAGS-1:0] fill_outstanding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_outstanding_q <= '0;
    end else begin
      if (queue_slot_rtag_valid && (queue_slot_rtag.kind == LMC_RET_FILL)) begin
        fill_outstanding_q[queue_slot_rtag.index[1:0]] <= 1'b1;
      end
      if (slot_all_cpl.valid && (slot_all_cpl.tag.kind == LMC_RET_FILL)) begin
        fill_outstanding_q[slot_all_cpl.tag.index[1:0]] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (slot_all_cpl.valid && (slot_all_cpl.tag.kind == LMC_RET_FILL)) begin
      assume (slot_all_cpl.tag.index < LMC_TAG_IDX_W'(FILL_TAGS));
      assume (fill_outstanding_q[slot_all_cpl.tag.index[1:0]]);
    end
  end

  // Ways a read leaves: its tag after a DRAM issue, or a forward taken
  logic read_issue_out;
  logic forward_out;

  assign read_issue_out = queue_slot_rtag_valid && (queue_slot_rtag.kind != LMC_RET_FILL);
  assign forward_out    = queue_all_fwd.valid
                        && ((queue_all_fwd.tag.kind != LMC_RET_HOST) || host_queue_fwd_ready);

  // Places a read can be in
  logic [COUNT_W-1:0] read_places;
  logic [COUNT_W-1:0] watch_places;

  always_comb begin
    read_places  = COUNT_W'(read_issue_out) + COUNT_W'(dut.u_forward.stage_valid_m1);
    watch_places = COUNT_W'(read_issue_out && (queue_slot_rtag == watch_tag))
                 + COUNT_W'(dut.u_forward.stage_valid_m1 && (dut.u_forward.stage_tag_m1 == watch_tag));
    for (int unsigned entry = 0; entry < RD_ENTRIES; entry++) begin
      read_places  = read_places + COUNT_W'(dut.rd_alloc[entry]);
      watch_places = watch_places + COUNT_W'(dut.rd_alloc[entry] && (dut.rd_tag[entry] == watch_tag));
    end
    for (int unsigned slot = 0; slot < 2; slot++) begin
      read_places  = read_places + COUNT_W'(dut.u_forward.fifo_valid[slot]);
      watch_places = watch_places + COUNT_W'(dut.u_forward.fifo_valid[slot]
                                             && (dut.u_forward.fifo_entry[slot].tag == watch_tag));
    end
  end

  // Ghost counts of reads in, reads out and the watched tag
  logic [COUNT_W-1:0] reads_pending_q;
  logic [COUNT_W-1:0] watch_pending_q;
  logic               watch_in;
  logic               watch_out;

  assign watch_in  = accept_read && (map_queue_req.tag == watch_tag);
  assign watch_out = (read_issue_out && (queue_slot_rtag == watch_tag))
                   || (forward_out && (queue_all_fwd.tag == watch_tag));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_pending_q <= '0;
      watch_pending_q <= '0;
    end else begin
      reads_pending_q <= reads_pending_q + COUNT_W'(accept_read) - COUNT_W'(read_issue_out)
                       - COUNT_W'(forward_out);
      watch_pending_q <= watch_pending_q + COUNT_W'(watch_in) - COUNT_W'(watch_out);
    end
  end

  // The owner of a read tag reuses it only after the read has left
  always_comb begin
    if (watch_pending_q != '0) begin
      assume (!(map_queue_valid && req_read && (map_queue_req.tag == watch_tag)));
    end
  end

  // Watched write: one host or copy write with strobes and no mirror half
  logic                          watch_write_start;
  logic                          watch_write_q;
  logic                          watch_merged_q;
  logic [WR_IDX_W-1:0]           watch_entry_q;
  lmc_dram_addr_t                watch_addr_q;
  logic [LMC_AXI_STRB_WIDTH-1:0] watch_strb_q;
  logic                          watch_write_out;

  assign watch_write_start = watch_start && !watch_write_q && accept_write && !map_queue_req.mirror
                           && (map_queue_req.strb != '0)
                           && ((map_queue_req.kind == LMC_REQ_HOST_WR) || (map_queue_req.kind == LMC_REQ_COPY_WR));
  assign watch_write_out   = watch_write_q && dut.issue_wr && (dut.issue_index == watch_entry_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_write_q  <= 1'b0;
      watch_merged_q <= 1'b0;
      watch_entry_q  <= '0;
      watch_addr_q   <= '0;
      watch_strb_q   <= '0;
    end else if (watch_write_start) begin
      watch_write_q  <= 1'b1;
      watch_merged_q <= dut.enq_wr_merge;
      watch_entry_q  <= dut.enq_wr_merge ? dut.wr_newest_index : dut.wr_first_free_index;
      watch_addr_q   <= map_queue_req.addr;
      watch_strb_q   <= map_queue_req.strb;
    end else if (watch_write_out) begin
      watch_write_q <= 1'b0;
    end
  end

  // Mirror halves owed
  logic [1:0] mirror_owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mirror_owed_q <= '0;
    end else begin
      mirror_owed_q <= mirror_owed_q + 2'(accept_write && map_queue_req.mirror) - 2'(dut.mirror_go);
    end
  end

  // Allocated entries per queue
  logic [6:0] rd_count;
  logic [6:0] wr_count;

  always_comb begin
    rd_count = '0;
    wr_count = '0;
    for (int unsigned entry = 0; entry < RD_ENTRIES; entry++) begin
      rd_count = rd_count + 7'(dut.rd_alloc[entry]);
    end
    for (int unsigned entry = 0; entry < WR_ENTRIES; entry++) begin
      wr_count = wr_count + 7'(dut.wr_alloc[entry]);
    end
  end

  // Strengthening invariants
  //
  // Induction starts from any state in which these hold, so they tie the
  // entry flags to the issue register, the pin and wait counts to the read
  // entries that cause them, and the holding lines to the fill tags.
  logic                  pick_read_q;
  logic                  pick_write_q;
  logic                  pick_fill_q;
  logic                  pin_mismatch;
  logic                  war_mismatch;
  logic                  open_conflict;
  logic                  newest_conflict;
  logic                  view_mismatch;
  logic                  hold_mismatch;
  logic [WR_ENTRIES-1:0] late_free;

  localparam logic [2:0] HOLD_FREE  = 3'd0;
  localparam logic [2:0] HOLD_READ  = 3'd2;
  localparam logic [2:0] HOLD_MERGE = 3'd5;

  assign pick_read_q  = pick_q.valid && (pick_q.src == LMC_SRC_READ);
  assign pick_write_q = pick_q.valid && (pick_q.src == LMC_SRC_WRITE);
  assign pick_fill_q  = pick_q.valid && (pick_q.src == LMC_SRC_FILL);
  assign late_free    = dut.wr_alloc & dut.wr_issued & ~dut.wr_pinned;

  lmc_sched_ent_t [RD_ENTRIES-1:0] rd_view_q;
  lmc_sched_ent_t [WR_ENTRIES-1:0] wr_view_q;

  always_ff @(posedge clk) begin
    rd_view_q <= rst_n ? queue_sched_rd_ent : '0;
    wr_view_q <= rst_n ? queue_sched_wr_ent : '0;
  end

  always_comb begin
    pin_mismatch = 1'b0;
    war_mismatch = 1'b0;
    for (int unsigned entry = 0; entry < WR_ENTRIES; entry++) begin
      int unsigned pins;
      int unsigned waits;
      pins  = 0;
      waits = 32'(dut.war_end_valid_q && (dut.war_end_index_q == WR_IDX_W'(entry)));
      for (int unsigned read = 0; read < RD_ENTRIES; read++) begin
        if (dut.rd_alloc[read] && (dut.rd_link[read] == WR_IDX_W'(entry))) begin
          if (dut.rd_fwd[read]) begin
            pins++;
          end else if (!dut.rd_drop[read] && dut.rd_war[read]) begin
            waits++;
          end
        end
      end
      pin_mismatch |= (32'(dut.wr_pin_count[entry]) != pins);
      war_mismatch |= (32'(dut.wr_war_count[entry]) != waits);
      pin_mismatch |= !dut.wr_alloc[entry] && (dut.wr_pin_count[entry] != '0);
      war_mismatch |= (!dut.wr_alloc[entry] || dut.wr_picked[entry] || dut.wr_issued[entry])
                    && (dut.wr_war_count[entry] != '0);
    end
  end

  always_comb begin
    open_conflict   = 1'b0;
    newest_conflict = 1'b0;
    for (int unsigned first = 0; first < WR_ENTRIES; first++) begin
      for (int unsigned second = first + 1; second < WR_ENTRIES; second++) begin
        if ((dut.wr_addr[first] == dut.wr_addr[second]) && dut.wr_live[first] && dut.wr_live[second]) begin
          newest_conflict |= dut.wr_newest[first] && dut.wr_newest[second];
          open_conflict   |= !dut.wr_picked[first] && !dut.wr_picked[second]
                           && !dut.wr_closed[first] && !dut.wr_closed[second];
        end
      end
    end

    // A live entry that is not the newest of its line has a live successor
    // waiting for it, and an entry waits only behind a live entry of its line
    for (int unsigned entry = 0; entry < WR_ENTRIES; entry++) begin
      logic successor;
      successor = 1'b0;
      for (int unsigned other = 0; other < WR_ENTRIES; other++) begin
        successor |= (other != entry) && dut.wr_live[other] && dut.wr_waw[other]
                    && (dut.wr_waw_index[other] == WR_IDX_W'(entry));
      end
      newest_conflict |= dut.wr_live[entry] && !dut.wr_newest[entry] && !successor;
      newest_conflict |= dut.wr_alloc[entry] && dut.wr_waw[entry]
                       && ((dut.wr_waw_index[entry] == WR_IDX_W'(entry))
                           || !dut.wr_live[dut.wr_waw_index[entry]]
                           || (dut.wr_addr[dut.wr_waw_index[entry]] != dut.wr_addr[entry]));
    end
  end

  always_comb begin
    view_mismatch = 1'b0;
    for (int unsigned entry = 0; entry < RD_ENTRIES; entry++) begin
      view_mismatch |= (dut.u_rd_entries.rd_view_valid[entry]
                        != (dut.rd_alloc[entry] && !dut.rd_fwd[entry] && !dut.rd_drop[entry]
                            && !dut.rd_picked[entry]));
    end
    for (int unsigned entry = 0; entry < WR_ENTRIES; entry++) begin
      view_mismatch |= dut.u_wr_entries.wr_view_valid[entry]
                     && (!dut.u_wr_entries.wr_schedulable[entry]
                         || (dut.u_wr_entries.wr_view_fill[entry] != dut.wr_needs_fill[entry]));
    end
  end

  always_comb begin
    hold_mismatch = 1'b0;
    for (int unsigned line = 0; line < FILL_TAGS; line++) begin
      hold_mismatch |= (fill_outstanding_q[line] && (dut.u_fill.hold_state[line] != HOLD_READ));
      for (int unsigned other = line + 1; other < FILL_TAGS; other++) begin
        hold_mismatch |= (dut.u_fill.hold_state[line] != HOLD_FREE) && (dut.u_fill.hold_state[other] != HOLD_FREE)
                       && (dut.u_fill.hold_owner[line] == dut.u_fill.hold_owner[other]);
      end
      hold_mismatch |= (dut.u_fill.hold_state[line] > HOLD_MERGE);

      // A busy line belongs to a live entry that is filled only once merged
      if (dut.u_fill.hold_state[line] != HOLD_FREE) begin
        hold_mismatch |= !dut.wr_alloc[dut.u_fill.hold_owner[line]] || dut.wr_issued[dut.u_fill.hold_owner[line]];
        hold_mismatch |= (dut.u_fill.hold_state[line] != HOLD_MERGE) && dut.wr_filled[dut.u_fill.hold_owner[line]];
      end

      // A line waits for its fill read from the pick until the data returns
      hold_mismatch |= (dut.u_fill.hold_state[line] == HOLD_READ)
                     && !((pick_fill_q && (pick_q.entry[WR_IDX_W-1:0] == dut.u_fill.hold_owner[line]))
                          || (queue_slot_rtag_valid && (queue_slot_rtag.kind == LMC_RET_FILL)
                              && (queue_slot_rtag.index == LMC_TAG_IDX_W'(line)))
                          || fill_outstanding_q[line]);
      hold_mismatch |= queue_slot_rtag_valid && (queue_slot_rtag.kind == LMC_RET_FILL)
                     && (queue_slot_rtag.index == LMC_TAG_IDX_W'(line)) && (dut.u_fill.hold_state[line] != HOLD_READ);
      hold_mismatch |= queue_slot_rtag_valid && (queue_slot_rtag.kind == LMC_RET_FILL)
                     && (queue_slot_rtag.index == LMC_TAG_IDX_W'(line)) && fill_outstanding_q[line];
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !first_q) begin
      // Read entries against the issue register
      for (int unsigned entry = 0; entry < RD_ENTRIES; entry++) begin
        assert (!(dut.rd_alloc[entry] && dut.rd_picked[entry])
                || (pick_read_q && (pick_q.entry == LMC_WR_IDX_W'(entry))));
        assert (!(dut.rd_alloc[entry] && dut.rd_picked[entry]) || (!dut.rd_fwd[entry] && !dut.rd_drop[entry]));
        assert (!(dut.rd_alloc[entry] && dut.rd_fwd[entry]) || !dut.rd_drop[entry]);
        assert (!dut.rd_alloc[entry] || (dut.rd_tag[entry].kind != LMC_RET_FILL));
      end
      assert (!pick_read_q || ((pick_q.entry < LMC_WR_IDX_W'(RD_ENTRIES))
                               && dut.rd_alloc[pick_q.entry[RD_IDX_W-1:0]]
                               && dut.rd_picked[pick_q.entry[RD_IDX_W-1:0]]));

      // Write entries against the issue register
      for (int unsigned entry = 0; entry < WR_ENTRIES; entry++) begin
        assert (!(dut.wr_alloc[entry] && (dut.wr_picked[entry] || dut.wr_issued[entry]))
                || (!dut.wr_needs_fill[entry] && !dut.wr_waw[entry] && !dut.entry_hold[entry]));
        assert (!(dut.wr_alloc[entry] && dut.wr_picked[entry] && !dut.wr_issued[entry])
                || (pick_write_q && (pick_q.entry == LMC_WR_IDX_W'(entry))));
      end
      assert (!pick_write_q || ((pick_q.entry < LMC_WR_IDX_W'(WR_ENTRIES))
                                && dut.wr_alloc[pick_q.entry[WR_IDX_W-1:0]]
                                && dut.wr_picked[pick_q.entry[WR_IDX_W-1:0]]
                                && !dut.wr_issued[pick_q.entry[WR_IDX_W-1:0]]
                                && !dut.wr_needs_fill[pick_q.entry[WR_IDX_W-1:0]]));
      assert (!pick_fill_q || ((pick_q.entry < LMC_WR_IDX_W'(WR_ENTRIES))
                               && dut.entry_hold[pick_q.entry[WR_IDX_W-1:0]]
                               && (dut.u_fill.hold_state[dut.entry_line[pick_q.entry[WR_IDX_W-1:0]]] == HOLD_READ)));
      assert (!(queue_slot_rtag_valid && (queue_slot_rtag.kind == LMC_RET_FILL))
              || (queue_slot_rtag.index < LMC_TAG_IDX_W'(FILL_TAGS)));
      assert (((late_free - 1'b1) & late_free) == '0);

      // Free entry registers, counts and ordering tables
      assert (!dut.rd_free_valid || !dut.rd_alloc[dut.queue_sched_rd_free]);
      assert (!dut.wr_free_valid || !dut.wr_alloc[dut.wr_first_free_index]);
      assert (!pin_mismatch);
      assert (!war_mismatch);
      assert (!open_conflict);
      assert (!newest_conflict);
      assert (!view_mismatch);

      // A waiting mirror half is a plain write
      assert (!dut.mirror_valid_q
              || (((dut.mirror_req_q.kind == LMC_REQ_HOST_WR) || (dut.mirror_req_q.kind == LMC_REQ_COPY_WR))
                  && !dut.mirror_req_q.mirror));

      // Forward queue fills from slot 0 and holds at most two lines
      assert (!dut.u_forward.fifo_valid[1] || dut.u_forward.fifo_valid[0]);
      assert (!(dut.u_forward.fifo_valid[1] && dut.u_forward.stage_valid_m1));

      // Holding lines
      assert (!hold_mismatch);

      // A view entry keeps its address and fill flag while it stays valid, as
      // the scheduler proof assumes
      for (int unsigned entry = 0; entry < RD_ENTRIES; entry++) begin
        assert (!(queue_sched_rd_ent[entry].valid && rd_view_q[entry].valid)
                || ((queue_sched_rd_ent[entry].bank == rd_view_q[entry].bank)
                    && (queue_sched_rd_ent[entry].row == rd_view_q[entry].row)
                    && (queue_sched_rd_ent[entry].col == rd_view_q[entry].col)
                    && (queue_sched_rd_ent[entry].fill == rd_view_q[entry].fill)));
      end
      for (int unsigned entry = 0; entry < WR_ENTRIES; entry++) begin
        assert (!(queue_sched_wr_ent[entry].valid && wr_view_q[entry].valid)
                || ((queue_sched_wr_ent[entry].bank == wr_view_q[entry].bank)
                    && (queue_sched_wr_ent[entry].row == wr_view_q[entry].row)
                    && (queue_sched_wr_ent[entry].col == wr_view_q[entry].col)
                    && (queue_sched_wr_ent[entry].fill == wr_view_q[entry].fill)));
      end
    end
  end

  // Conservation properties
  always_ff @(posedge clk) begin
    if (rst_n && !first_q) begin
      // Every accepted read is in exactly one place until it leaves
      assert (read_places == reads_pending_q);
      assert (watch_places == watch_pending_q);
      assert (watch_pending_q <= COUNT_W'(1));

      // The enqueue stage takes one request at a time and loses none, and no
      // write passes a waiting mirror half
      assert (!(accept && dut.mirror_go));
      assert (!(accept_write && dut.mirror_valid_q));
      assert (!accept_read || dut.rd_alloc_valid);
      assert (!accept_write || dut.enq_wr_merge || dut.wr_alloc_valid || dut.enq_wr_drop);

      // A watched write is never dropped, and stays in its entry until issue
      assert (!watch_write_start || dut.enq_wr_merge || dut.wr_alloc_valid);
      if (watch_write_q) begin
        assert (dut.wr_alloc[watch_entry_q] && !dut.wr_issued[watch_entry_q]);
        assert (dut.wr_addr[watch_entry_q] == watch_addr_q);
        assert ((dut.wr_strb[watch_entry_q] & watch_strb_q) == watch_strb_q);
      end

      // A write entry issues once, and only when live and filled
      assert (!dut.issue_wr || (dut.wr_alloc[dut.issue_index] && !dut.wr_issued[dut.issue_index]
                                && !dut.wr_needs_fill[dut.issue_index]));

      // Each mirror half is enqueued exactly once
      assert (mirror_owed_q == 2'(dut.mirror_valid_q));

      // Occupancy counters match the valid bits
      assert (queue_regs_rd_count == rd_count);
      assert (queue_regs_wr_count == wr_count);
      assert (queue_sched_rd_count == rd_count);
      assert (queue_sched_wr_count == wr_count);
      assert (!queue_seq_empty || ((rd_count == '0) && (wr_count == '0) && !dut.mirror_valid_q));

      // Interesting states are reachable
      cover (watch_write_out && watch_merged_q);
      cover (watch_write_q && (dut.wr_strb[watch_entry_q] != watch_strb_q) && watch_write_out);
      cover (watch_out && forward_out && (queue_all_fwd.tag.kind == LMC_RET_HOST));
      cover (watch_out && read_issue_out);
      cover (forward_out && (queue_all_fwd.tag.kind == LMC_RET_SCRUB));
      cover (watch_write_q && dut.fill_done_valid && (dut.fill_done_index == watch_entry_q));
      cover (dut.mirror_go);
      cover (sched_queue_pick.valid && sched_queue_pick.fast);
      cover (accept_write && (rd_count == 7'(RD_ENTRIES)));
      cover (rd_count == 7'(RD_ENTRIES));
      cover (wr_count == 7'(WR_ENTRIES));
    end
  end

endmodule

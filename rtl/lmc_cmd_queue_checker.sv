// Command queue assertions

module lmc_cmd_queue_checker
  import lmc_pkg::*;
#(
    parameter int unsigned RD_ENTRIES = LMC_RD_ENTRIES,
    parameter int unsigned WR_ENTRIES = LMC_WR_ENTRIES,
    localparam int unsigned RD_IDX_W = (RD_ENTRIES > 1) ? $clog2(RD_ENTRIES) : 1,
    localparam int unsigned WR_IDX_W = (WR_ENTRIES > 1) ? $clog2(WR_ENTRIES) : 1,
    localparam int unsigned COUNT_W = $clog2(RD_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input lmc_req_t                        map_queue_req,
    input logic                            map_queue_valid,
    input logic                            queue_map_rd_ready,
    input logic                            queue_map_wr_ready,
    input lmc_rd_fwd_t                     queue_all_fwd,
    input logic                            host_queue_fwd_ready,
    input lmc_sched_ent_t [RD_ENTRIES-1:0] queue_sched_rd_ent,
    input lmc_sched_ent_t [WR_ENTRIES-1:0] queue_sched_wr_ent,
    input logic [RD_ENTRIES-1:0][RD_ENTRIES-1:0] queue_sched_rd_same,
    input logic [WR_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_wr_same,
    input logic [RD_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_rw_same,
    input lmc_pick_t                       sched_queue_pick,
    input logic           [WR_ENTRIES-1:0] sched_queue_wr_closed,
    input logic           [           6:0] queue_sched_rd_count,
    input logic           [           6:0] queue_sched_wr_count,
    input logic           [  RD_IDX_W-1:0] queue_sched_rd_free,
    input logic                            queue_seq_empty,
    input logic                            queue_host_wr_ack,
    // verilator lint_off UNUSEDSIGNAL
    // Only the valid and routing fields of these are checked
    input lmc_cmd_issue_t                  sched_all_cmd,
    input lmc_wr_line_t                    queue_slot_wline,
    input logic                            queue_slot_rtag_valid,
    input lmc_ret_tag_t                    queue_slot_rtag,
    input lmc_rd_cpl_t                     slot_all_cpl,
    // verilator lint_on UNUSEDSIGNAL

    // Enqueue stage
    input logic                      accept,
    input logic                      enq_valid,
    input logic                      mirror_valid_q,
    input lmc_req_t                  mirror_req_q,
    input logic                      rd_ready_q,
    input logic                      wr_ready_q,
    input logic                      rd_free_valid,
    input logic                      wr_free_valid,
    input logic                      enq_wr_merge,
    input logic                      rd_alloc_fwd,
    input logic                      rd_alloc_drop,
    input logic     [ LMC_WORDS-1:0] merge_rmw,
    input logic     [  WR_IDX_W-1:0] wr_newest_index,
    input logic                      rd_alloc_valid,
    input logic                      wr_alloc_valid,
    input logic     [RD_ENTRIES-1:0] rd_first_free,
    input logic     [WR_ENTRIES-1:0] wr_first_free,

    // Entry state
    input logic           [RD_ENTRIES-1:0]               rd_alloc,
    input logic           [RD_ENTRIES-1:0]               rd_fwd,
    input logic           [RD_ENTRIES-1:0]               rd_drop,
    input logic           [RD_ENTRIES-1:0]               rd_war,
    input logic           [RD_ENTRIES-1:0]               rd_picked,
    input logic           [RD_ENTRIES-1:0][WR_IDX_W-1:0] rd_link,
    input lmc_ret_tag_t   [RD_ENTRIES-1:0]               rd_tag,
    input logic           [WR_ENTRIES-1:0]               wr_alloc,
    input logic           [WR_ENTRIES-1:0]               wr_live,
    input logic           [WR_ENTRIES-1:0]               wr_newest,
    input logic           [WR_ENTRIES-1:0]               wr_picked,
    input logic           [WR_ENTRIES-1:0]               wr_issued,
    input logic           [WR_ENTRIES-1:0]               wr_waw,
    input logic           [WR_ENTRIES-1:0][WR_IDX_W-1:0] wr_waw_index,
    input logic           [WR_ENTRIES-1:0]               entry_hold,
    input logic           [WR_ENTRIES-1:0]               entry_fill_ready,
    input logic                                          fwd_busy,
    input logic                                          hold_busy,
    input logic           [WR_ENTRIES-1:0]               wr_pinned,
    input logic           [WR_ENTRIES-1:0]               wr_closed,
    input logic           [WR_ENTRIES-1:0]               wr_complete,
    input logic           [WR_ENTRIES-1:0]               wr_needs_fill,
    input lmc_dram_addr_t [WR_ENTRIES-1:0]               wr_addr,
    input logic           [WR_ENTRIES-1:0][ COUNT_W-1:0] wr_pin_count,
    input logic           [WR_ENTRIES-1:0][ COUNT_W-1:0] wr_war_count,

    // Buffer ports and issue
    input logic                enq_write_m1,
    input logic                fill_write_m1,
    input logic                enq_rmw_read,
    input logic                merge_grant,
    input logic                copy_grant,
    input logic                fwd_grant,
    input logic                fwd_retire_valid,
    input logic [RD_IDX_W-1:0] fwd_retire_index,
    input logic                war_end_valid_q,
    input logic [WR_IDX_W-1:0] war_end_index_q,
    input logic                issue_rd,
    input logic                issue_wr,
    input logic                issue_fill,
    input logic [WR_IDX_W-1:0] issue_index
);

  localparam int unsigned FILL_TAGS = 1 << LMC_TAG_IDX_W;

  logic                            open_conflict;
  logic                            newest_conflict;
  logic                            pin_mismatch;
  logic                            war_mismatch;
  logic                            pick_write_ready;
  logic                            pick_fill_ready;
  logic                            pick_read_ready;
  logic           [ FILL_TAGS-1:0] fill_outstanding;
  logic           [          31:0] reads_accepted;
  logic           [          31:0] reads_retired;
  logic                            fill_forward_source_complete;
  logic                            view_mismatch;
  logic                            chain_broken;
  logic                            settled_broken;
  logic                            fill_tag_held;
  lmc_sched_ent_t [RD_ENTRIES-1:0] rd_view_q;
  lmc_sched_ent_t [WR_ENTRIES-1:0] wr_view_q;
  logic                            view_moved;

  // True when an entry valid in both cycles changed its address or fill flag
  function automatic logic view_changed(lmc_sched_ent_t current, lmc_sched_ent_t previous);
    return current.valid && previous.valid &&
           ((current.bank != previous.bank) || (current.row != previous.row) ||
            (current.col != previous.col) || (current.fill != previous.fill));
  endfunction

  // One open and one newest entry per line
  always_comb begin
    open_conflict   = 1'b0;
    newest_conflict = 1'b0;
    for (int first = 0; first < WR_ENTRIES; first++) begin
      for (int second = first + 1; second < WR_ENTRIES; second++) begin
        if (wr_addr[first] == wr_addr[second]) begin
          if (wr_live[first] && wr_live[second] && wr_newest[first] && wr_newest[second]) begin
            newest_conflict = 1'b1;
          end
          if (wr_live[first] && wr_live[second] && !wr_picked[first] && !wr_picked[second] &&
              !wr_closed[first] && !wr_closed[second]) begin
            open_conflict = 1'b1;
          end
        end
      end
    end
  end

  // Entries of one line form a chain, each waiting for the one before
  always_comb begin
    chain_broken = 1'b0;
    for (int entry = 0; entry < WR_ENTRIES; entry++) begin
      logic successor;
      successor = 1'b0;
      for (int other = 0; other < WR_ENTRIES; other++) begin
        if ((other != entry) && wr_live[other] && wr_waw[other] &&
            (wr_waw_index[other] == WR_IDX_W'(entry))) begin
          successor = 1'b1;
        end
      end
      if (wr_live[entry] && !wr_newest[entry] && !successor) begin
        chain_broken = 1'b1;
      end
      if (wr_alloc[entry] && wr_waw[entry] &&
          ((wr_waw_index[entry] == WR_IDX_W'(entry)) || !wr_live[wr_waw_index[entry]] ||
           (wr_addr[wr_waw_index[entry]] != wr_addr[entry]))) begin
        chain_broken = 1'b1;
      end
    end
  end

  // Selected and issued entries wait for nothing, and only live entries own counts
  always_comb begin
    settled_broken = 1'b0;
    fill_tag_held  = 1'b0;
    for (int entry = 0; entry < WR_ENTRIES; entry++) begin
      if (wr_alloc[entry] && (wr_picked[entry] || wr_issued[entry]) &&
          (wr_needs_fill[entry] || wr_waw[entry] || entry_hold[entry] ||
           (wr_war_count[entry] != '0))) begin
        settled_broken = 1'b1;
      end
      if (!wr_alloc[entry] &&
          ((wr_pin_count[entry] != '0) || (wr_war_count[entry] != '0) || entry_hold[entry])) begin
        settled_broken = 1'b1;
      end
      if (wr_alloc[entry] && wr_picked[entry] && !wr_issued[entry] &&
          !(issue_wr && (issue_index == WR_IDX_W'(entry)))) begin
        settled_broken = 1'b1;
      end
    end
    for (int entry = 0; entry < RD_ENTRIES; entry++) begin
      if (rd_alloc[entry] && (rd_tag[entry].kind == LMC_RET_FILL)) begin
        fill_tag_held = 1'b1;
      end
      if (rd_alloc[entry] && rd_picked[entry] &&
          (rd_fwd[entry] || rd_drop[entry] || !issue_rd ||
           (sched_all_cmd.col_entry[RD_IDX_W-1:0] != RD_IDX_W'(entry)))) begin
        settled_broken = 1'b1;
      end
    end
  end

  // Pin and wait counts agree with the read entries that cause them. A wait
  // that an issued read ended is still counted in the cycle after its issue.
  always_comb begin
    pin_mismatch = 1'b0;
    war_mismatch = 1'b0;
    for (int entry = 0; entry < WR_ENTRIES; entry++) begin
      int pins;
      int waits;
      pins  = 0;
      waits = int'(war_end_valid_q && (war_end_index_q == WR_IDX_W'(entry)));
      for (int read = 0; read < RD_ENTRIES; read++) begin
        if (rd_alloc[read] && (rd_link[read] == WR_IDX_W'(entry))) begin
          if (rd_fwd[read]) begin
            pins++;
          end else if (!rd_drop[read] && rd_war[read]) begin
            waits++;
          end
        end
      end
      if (int'(wr_pin_count[entry]) != pins) begin
        pin_mismatch = 1'b1;
      end
      if (int'(wr_war_count[entry]) != waits) begin
        war_mismatch = 1'b1;
      end
    end
  end

  // Every valid view entry is schedulable now, with the fill flag it needs
  always_comb begin
    view_mismatch = 1'b0;
    for (int entry = 0; entry < RD_ENTRIES; entry++) begin
      if (queue_sched_rd_ent[entry].valid &&
          !(rd_alloc[entry] && !rd_fwd[entry] && !rd_drop[entry] && !rd_picked[entry])) begin
        view_mismatch = 1'b1;
      end
    end
    for (int entry = 0; entry < WR_ENTRIES; entry++) begin
      logic write_ready;
      logic fill_ready;
      write_ready = !wr_needs_fill[entry] && !entry_hold[entry] && (wr_war_count[entry] == '0);
      fill_ready  = wr_needs_fill[entry] && entry_fill_ready[entry];
      if (queue_sched_wr_ent[entry].valid &&
          (!(wr_alloc[entry] && !wr_issued[entry] && !wr_picked[entry] && !wr_waw[entry] &&
             (write_ready || fill_ready)) ||
           (queue_sched_wr_ent[entry].fill != wr_needs_fill[entry]))) begin
        view_mismatch = 1'b1;
      end
    end
  end

  // Compare every view entry with its fields of the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_view_q <= '0;
      wr_view_q <= '0;
    end else begin
      rd_view_q <= queue_sched_rd_ent;
      wr_view_q <= queue_sched_wr_ent;
    end
  end

  always_comb begin
    view_moved = 1'b0;
    for (int entry = 0; entry < RD_ENTRIES; entry++) begin
      view_moved |= view_changed(queue_sched_rd_ent[entry], rd_view_q[entry]);
    end
    for (int entry = 0; entry < WR_ENTRIES; entry++) begin
      view_moved |= view_changed(queue_sched_wr_ent[entry], wr_view_q[entry]);
    end
  end

  // Readiness of the picked entry
  assign pick_write_ready = queue_sched_wr_ent[sched_queue_pick.entry[WR_IDX_W-1:0]].valid &&
                            !queue_sched_wr_ent[sched_queue_pick.entry[WR_IDX_W-1:0]].fill &&
                            !wr_needs_fill[sched_queue_pick.entry[WR_IDX_W-1:0]];
  assign pick_fill_ready  = queue_sched_wr_ent[sched_queue_pick.entry[WR_IDX_W-1:0]].valid &&
                            queue_sched_wr_ent[sched_queue_pick.entry[WR_IDX_W-1:0]].fill;
  assign pick_read_ready = sched_queue_pick.fast ?
      (rd_alloc_valid && accept && !rd_alloc_fwd && !rd_alloc_drop &&
       (sched_queue_pick.entry[RD_IDX_W-1:0] == queue_sched_rd_free)) :
      queue_sched_rd_ent[sched_queue_pick.entry[RD_IDX_W-1:0]].valid;

  assign fill_forward_source_complete = !fwd_retire_valid || rd_drop[fwd_retire_index] ||
                                        wr_complete[rd_link[fwd_retire_index]];

  // Fill tags given out and not yet returned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_outstanding <= '0;
      reads_accepted   <= '0;
      reads_retired    <= '0;
    end else begin
      if (queue_slot_rtag_valid && (queue_slot_rtag.kind == LMC_RET_FILL)) begin
        fill_outstanding[queue_slot_rtag.index] <= 1'b1;
      end
      if (slot_all_cpl.valid && (slot_all_cpl.tag.kind == LMC_RET_FILL)) begin
        fill_outstanding[slot_all_cpl.tag.index] <= 1'b0;
      end
      reads_accepted <= reads_accepted + 32'(rd_alloc_valid);
      reads_retired  <= reads_retired + 32'(issue_rd) + 32'(fwd_retire_valid);
    end
  end

  // Input handshake per direction
  a_accept_offered :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> map_queue_valid);

  a_mirror_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && map_queue_req.mirror &&
    ((map_queue_req.kind == LMC_REQ_HOST_WR) || (map_queue_req.kind == LMC_REQ_COPY_WR))
    |=> !queue_map_wr_ready);

  a_read_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_ready_q |-> rd_free_valid);

  a_write_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ready_q |-> wr_free_valid);

  a_ready_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
    (queue_map_rd_ready == rd_ready_q) && (queue_map_wr_ready == wr_ready_q));

  a_one_enqueue :
  assert property (@(posedge clk) disable iff (!rst_n) !(accept && mirror_valid_q && wr_free_valid));

  // The entry the next read takes is free
  a_read_free_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_free_valid |-> !rd_alloc[queue_sched_rd_free]);

  // Occupancy counts equal the allocated entries
  a_read_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(queue_sched_rd_count) == 32'($countones(rd_alloc)));

  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(queue_sched_wr_count) == 32'($countones(wr_alloc)));

  a_one_late_free :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_alloc & wr_issued & ~wr_pinned));

  c_both_queues_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    (32'(queue_sched_rd_count) == RD_ENTRIES) && (32'(queue_sched_wr_count) == WR_ENTRIES));

  // Empty flag describes the queue in the same cycle
  a_empty_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_seq_empty == ((rd_alloc == '0) && (wr_alloc == '0) && !mirror_valid_q && !fwd_busy &&
                        !hold_busy && !queue_host_wr_ack && !queue_slot_rtag_valid &&
                        !queue_slot_wline.valid));

  // Host forwards held until taken
  a_forward_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_all_fwd.valid && (queue_all_fwd.tag.kind == LMC_RET_HOST) && !host_queue_fwd_ready
    |=> queue_all_fwd.valid && $stable(
      queue_all_fwd
  ));

  // Free lists never overfill
  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_alloc_valid |-> $onehot(
      rd_first_free
  ) && ((rd_first_free & rd_alloc) == '0));

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_alloc_valid |-> $onehot(
      wr_first_free
  ) && ((wr_first_free & wr_alloc) == '0));

  // Every accepted read sits in exactly one entry until issue or forward
  a_read_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) 32'($countones(
      rd_alloc
  )) == reads_accepted - reads_retired);

  // Ordering tables
  a_one_open_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !open_conflict);

  a_one_newest_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !newest_conflict);

  a_pin_count :
  assert property (@(posedge clk) disable iff (!rst_n) !pin_mismatch);

  a_war_count :
  assert property (@(posedge clk) disable iff (!rst_n) !war_mismatch);

  a_line_chain :
  assert property (@(posedge clk) disable iff (!rst_n) !chain_broken);

  a_picked_settled :
  assert property (@(posedge clk) disable iff (!rst_n) !settled_broken);

  a_read_tag_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_tag_held);

  a_mirror_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
    mirror_valid_q |-> !mirror_req_q.mirror &&
                       ((mirror_req_q.kind == LMC_REQ_HOST_WR) || (mirror_req_q.kind == LMC_REQ_COPY_WR)));

  a_merge_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    enq_wr_merge |-> wr_live[wr_newest_index] && !wr_picked[wr_newest_index] &&
                     !wr_pinned[wr_newest_index] && !wr_closed[wr_newest_index] &&
                     !sched_queue_wr_closed[wr_newest_index] &&
                     !(sched_queue_pick.valid && (sched_queue_pick.src == LMC_SRC_WRITE) &&
                       (sched_queue_pick.entry[WR_IDX_W-1:0] == wr_newest_index)));

  // Picks come only from the entries the scheduler declared closed
  a_pick_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_queue_pick.valid && (sched_queue_pick.src != LMC_SRC_READ)
    |-> sched_queue_wr_closed[sched_queue_pick.entry[WR_IDX_W-1:0]]);

  a_fast_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_queue_pick.valid && sched_queue_pick.fast |-> sched_queue_pick.src == LMC_SRC_READ);

  a_pinned_closed :
  assert property (@(posedge clk) disable iff (!rst_n) ((wr_alloc & wr_pinned & ~wr_closed) == '0));

  a_pinned_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_alloc & wr_pinned) != '0 |=> ((($past(
      wr_alloc & wr_pinned
  )) & ~wr_alloc) == '0));

  a_forward_complete :
  assert property (@(posedge clk) disable iff (!rst_n) fill_forward_source_complete);

  // Picks only of ready entries, never with a merge or fill pending
  a_pick_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_queue_pick.valid && (sched_queue_pick.src == LMC_SRC_WRITE) |-> pick_write_ready);

  a_pick_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_queue_pick.valid && (sched_queue_pick.src == LMC_SRC_FILL) |-> pick_fill_ready);

  a_pick_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_queue_pick.valid && (sched_queue_pick.src == LMC_SRC_READ) |-> pick_read_ready);

  a_issue_follows_pick :
  assert property (@(posedge clk) disable iff (!rst_n) sched_all_cmd.col.valid |-> $past(
      sched_queue_pick.valid
  ) && ($past(
      sched_queue_pick.src
  ) == sched_all_cmd.col_src) && ($past(
      sched_queue_pick.entry
  ) == sched_all_cmd.col_entry));

  // Entry fields name an existing entry of their queue
  a_pick_entry_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_queue_pick.valid |-> (32'(sched_queue_pick.entry) <
                                ((sched_queue_pick.src == LMC_SRC_READ) ? RD_ENTRIES : WR_ENTRIES)));

  a_issue_entry_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_all_cmd.col.valid |-> (32'(sched_all_cmd.col_entry) <
                                 ((sched_all_cmd.col_src == LMC_SRC_READ) ? RD_ENTRIES : WR_ENTRIES)));

  a_issue_write_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_wr |-> wr_live[issue_index] && !wr_needs_fill[issue_index]);

  // Buffer ports
  a_one_buffer_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(enq_write_m1 && fill_write_m1));

  a_view_registered :
  assert property (@(posedge clk) disable iff (!rst_n) !view_mismatch);

  // An entry keeps its address and fill flag while it stays in the view,
  // which stage 2 of the scheduler relies on
  a_view_entry_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !view_moved);

  a_merge_read_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    enq_wr_merge && (merge_rmw != '0) |-> enq_rmw_read);

  a_one_portb_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {enq_rmw_read, merge_grant, copy_grant, fwd_grant}
  ));

  // Outputs one cycle after issue
  a_wline_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) queue_slot_wline.valid == $past(issue_wr));

  a_rtag_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) queue_slot_rtag_valid == $past(
      issue_rd || issue_fill
  ));

  // Fill data only for a fill in flight
  a_fill_return_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_all_cpl.valid && (slot_all_cpl.tag.kind == LMC_RET_FILL)
    |-> fill_outstanding[slot_all_cpl.tag.index]);

  a_fill_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_slot_rtag_valid && (queue_slot_rtag.kind == LMC_RET_FILL)
    |-> !fill_outstanding[queue_slot_rtag.index]);

  // The enqueue stage never runs without a request
  a_enqueue_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_alloc_valid || wr_alloc_valid || enq_wr_merge) |-> enq_valid);

  // Same-bank matrices agree with the banks of every allocated pair
  logic same_bank_ok;

  always_comb begin
    same_bank_ok = 1'b1;
    for (int entry = 0; entry < RD_ENTRIES; entry++) begin
      for (int other = 0; other < RD_ENTRIES; other++) begin
        if (rd_alloc[entry] && rd_alloc[other] && (queue_sched_rd_same[entry][other] !=
                                                   (queue_sched_rd_ent[entry].bank ==
                                                    queue_sched_rd_ent[other].bank))) begin
          same_bank_ok = 1'b0;
        end
      end
      for (int other = 0; other < WR_ENTRIES; other++) begin
        if (rd_alloc[entry] && wr_alloc[other] && (queue_sched_rw_same[entry][other] !=
                                                   (queue_sched_rd_ent[entry].bank ==
                                                    queue_sched_wr_ent[other].bank))) begin
          same_bank_ok = 1'b0;
        end
      end
    end
    for (int entry = 0; entry < WR_ENTRIES; entry++) begin
      for (int other = 0; other < WR_ENTRIES; other++) begin
        if (wr_alloc[entry] && wr_alloc[other] && (queue_sched_wr_same[entry][other] !=
                                                   (queue_sched_wr_ent[entry].bank ==
                                                    queue_sched_wr_ent[other].bank))) begin
          same_bank_ok = 1'b0;
        end
      end
    end
  end

  a_same_bank_matrix :
  assert property (@(posedge clk) disable iff (!rst_n) same_bank_ok);

endmodule

bind lmc_cmd_queue lmc_cmd_queue_checker #(
    .RD_ENTRIES(RD_ENTRIES),
    .WR_ENTRIES(WR_ENTRIES)
) u_checker (.*);

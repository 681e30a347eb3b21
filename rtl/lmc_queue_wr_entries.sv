// Write queue entries

module lmc_queue_wr_entries
  import lmc_pkg::*;
#(
    parameter int unsigned RD_ENTRIES = LMC_RD_ENTRIES,
    parameter int unsigned WR_ENTRIES = LMC_WR_ENTRIES,
    localparam int unsigned WR_IDX_W = (WR_ENTRIES > 1) ? $clog2(WR_ENTRIES) : 1,
    localparam int unsigned COUNT_W = $clog2(RD_ENTRIES + 1)
) (
    input logic        clk,
    input logic        rst_n,
    input logic        cfg_merged,
    input logic [11:0] cfg_due_window,

    // Enqueue compare address
    input  lmc_dram_addr_t                  enq_addr,
    output logic           [WR_ENTRIES-1:0] wr_line_eq,

    // Allocation of the registered free entry
    input  logic                                    alloc_valid,
    input  logic           [LMC_AXI_STRB_WIDTH-1:0] alloc_strb,
    input  logic           [         LMC_WORDS-1:0] alloc_poison,
    input  logic                                    alloc_qos_high,
    input  logic           [                  11:0] alloc_age,
    input  logic                                    alloc_past_cap,
    input  logic                                    alloc_due,
    input  lmc_row_state_e                          alloc_row_state,
    input  logic                                    alloc_waw,
    input  logic           [          WR_IDX_W-1:0] alloc_waw_index,
    input  logic                                    alloc_waw_ready,
    input  logic           [           COUNT_W-1:0] alloc_war_count,
    input  logic                                    alloc_war_any,
    input  logic           [        WR_ENTRIES-1:0] alloc_supersede,
    output logic           [        WR_ENTRIES-1:0] wr_first_free,
    output logic           [          WR_IDX_W-1:0] wr_first_free_index,
    output logic                                    wr_free_valid,
    output logic                                    wr_free_valid_next,

    // Entries the scheduler may select, closed to merging from now on
    input logic [WR_ENTRIES-1:0] sched_closed,

    // Merge into an open entry
    input logic                          merge_valid,
    input logic [          WR_IDX_W-1:0] merge_index,
    input logic [LMC_AXI_STRB_WIDTH-1:0] merge_strb,
    input logic [         LMC_WORDS-1:0] merge_poison,
    input logic                          merge_qos_high,

    // Forward pins and write-after-read waits
    input logic [WR_ENTRIES-1:0] pin_claim,
    input logic                  pin_dec_valid,
    input logic [  WR_IDX_W-1:0] pin_dec_index,
    input logic                  war_dec_valid,
    input logic [  WR_IDX_W-1:0] war_dec_index,

    // Fill merge commit
    input logic                 fill_done_valid,
    input logic [ WR_IDX_W-1:0] fill_done_index,
    input logic [LMC_WORDS-1:0] fill_done_bad,

    // Holding line state per entry
    input logic [WR_ENTRIES-1:0] entry_hold,
    input logic [WR_ENTRIES-1:0] entry_fill_ready,
    input logic                  copy_start_valid,
    input logic [  WR_IDX_W-1:0] copy_start_index,

    // Pick and issue of write commands
    input logic                pick_valid,
    input logic                pick_fill_valid,
    input logic [WR_IDX_W-1:0] pick_index,
    input logic                issue_valid,
    input logic [WR_IDX_W-1:0] issue_index,

    // Issued commands for row tracking
    input lmc_cmd_issue_t sched_all_cmd,

    // Entry state
    output logic           [WR_ENTRIES-1:0]                         wr_alloc,
    output logic           [WR_ENTRIES-1:0]                         wr_picked,
    output logic           [WR_ENTRIES-1:0]                         wr_issued,
    output logic           [WR_ENTRIES-1:0]                         wr_newest,
    output logic           [WR_ENTRIES-1:0]                         wr_pinned,
    output logic           [WR_ENTRIES-1:0]                         wr_closed,
    output logic           [WR_ENTRIES-1:0]                         wr_waw,
    output logic           [WR_ENTRIES-1:0][          WR_IDX_W-1:0] wr_waw_index,
    output logic           [WR_ENTRIES-1:0]                         wr_waw_ready,
    output logic           [WR_ENTRIES-1:0]                         wr_filled,
    output logic           [WR_ENTRIES-1:0]                         wr_complete,
    output logic           [WR_ENTRIES-1:0]                         wr_needs_fill,
    output logic           [WR_ENTRIES-1:0][LMC_AXI_STRB_WIDTH-1:0] wr_strb,
    output logic           [WR_ENTRIES-1:0][         LMC_WORDS-1:0] wr_written,
    output logic           [WR_ENTRIES-1:0][         LMC_WORDS-1:0] wr_full,
    output logic           [WR_ENTRIES-1:0][         LMC_WORDS-1:0] wr_poison,
    output lmc_dram_addr_t [WR_ENTRIES-1:0]                         wr_addr,
    output logic           [WR_ENTRIES-1:0][           COUNT_W-1:0] wr_pin_count,
    output logic           [WR_ENTRIES-1:0][           COUNT_W-1:0] wr_war_count,

    // Scheduler view
    output lmc_sched_ent_t [WR_ENTRIES-1:0]                 queue_sched_wr_ent,
    output logic           [WR_ENTRIES-1:0]                 queue_sched_wr_due,
    output logic           [WR_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_wr_older
);

  localparam int unsigned BYTES_PER_WORD = LMC_AXI_STRB_WIDTH / LMC_WORDS;

  logic           [    WR_ENTRIES-1:0]                     wr_qos_high;
  logic           [    WR_ENTRIES-1:0]                     wr_war_wait;
  logic           [    WR_ENTRIES-1:0][              11:0] wr_age;
  logic           [    WR_ENTRIES-1:0][              11:0] wr_age_next;
  logic           [    WR_ENTRIES-1:0][LMC_BANK_IDX_W-1:0] wr_bank;
  logic           [    WR_ENTRIES-1:0][     LMC_ROW_W-1:0] wr_row;
  lmc_row_state_e [    WR_ENTRIES-1:0]                     wr_row_state;
  logic           [    WR_ENTRIES-1:0]                     wr_load;
  logic           [    WR_ENTRIES-1:0]                     wr_alloc_next;
  logic           [    WR_ENTRIES-1:0]                     wr_retire;
  logic           [    WR_ENTRIES-1:0]                     wr_issue_onehot;
  logic           [    WR_ENTRIES-1:0]                     wr_pick_onehot;
  logic           [    WR_ENTRIES-1:0]                     wr_fill_pick_onehot;
  logic           [    WR_ENTRIES-1:0]                     wr_merge_onehot;
  logic           [    WR_ENTRIES-1:0]                     wr_fill_onehot;
  logic           [    WR_ENTRIES-1:0]                     wr_copy_onehot;
  logic           [    WR_ENTRIES-1:0]                     wr_pin_up;
  logic           [    WR_ENTRIES-1:0]                     wr_pin_down;
  logic           [    WR_ENTRIES-1:0]                     wr_war_down;
  logic           [    WR_ENTRIES-1:0]                     wr_schedulable;
  logic           [    WR_ENTRIES-1:0]                     wr_view_valid;
  logic           [    WR_ENTRIES-1:0]                     wr_view_valid_next;
  logic           [    WR_ENTRIES-1:0]                     wr_view_fill;
  logic           [    WR_ENTRIES-1:0]                     wr_past_cap;
  logic           [    WR_ENTRIES-1:0]                     wr_due;
  logic           [LMC_BANK_IDX_W-1:0]                     alloc_bank;
  logic           [     LMC_WORDS-1:0]                     merge_full;
  logic           [     LMC_WORDS-1:0]                     merge_any;
  logic           [     LMC_WORDS-1:0]                     alloc_full;
  logic           [     LMC_WORDS-1:0]                     alloc_any;
  logic                                                    alloc_partial;
  logic           [    WR_ENTRIES-1:0]                     free_now;
  logic           [    WR_ENTRIES-1:0]                     free_after;
  logic           [    WR_ENTRIES-1:0]                     first_now;
  logic           [    WR_ENTRIES-1:0]                     first_after;
  logic           [      WR_IDX_W-1:0]                     free_index_next;

  // Decode the registered free entry
  always_comb begin
    for (int entry = 0; entry < WR_ENTRIES; entry++) begin
      wr_first_free[entry] = wr_free_valid && (wr_first_free_index == WR_IDX_W'(entry));
    end
  end

  // Find the next free entry a cycle ahead. Entries freed in this cycle are
  // found one cycle later, which keeps retire decode off this search.
  assign free_now    = ~wr_alloc;
  assign free_after  = ~wr_alloc & ~wr_first_free;
  assign first_now   = WR_ENTRIES'(lmc_lowest_one(LMC_SEARCH_W'(free_now)));
  assign first_after = WR_ENTRIES'(lmc_lowest_one(LMC_SEARCH_W'(free_after)));

  always_comb begin
    logic [WR_ENTRIES-1:0] first;
    first           = alloc_valid ? first_after : first_now;
    free_index_next = WR_IDX_W'(lmc_onehot_index(LMC_SEARCH_W'(first)));
    wr_free_valid_next = (first != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_first_free_index <= '0;
      wr_free_valid       <= 1'b1;
    end else begin
      wr_first_free_index <= free_index_next;
      wr_free_valid       <= wr_free_valid_next;
    end
  end

  // Classify the strobes of each word
  always_comb begin
    for (int word = 0; word < LMC_WORDS; word++) begin
      merge_full[word] = &merge_strb[word*BYTES_PER_WORD+:BYTES_PER_WORD];
      merge_any[word]  = |merge_strb[word*BYTES_PER_WORD+:BYTES_PER_WORD];
      alloc_full[word] = &alloc_strb[word*BYTES_PER_WORD+:BYTES_PER_WORD];
      alloc_any[word]  = |alloc_strb[word*BYTES_PER_WORD+:BYTES_PER_WORD];
    end
  end

  assign alloc_partial = ((alloc_any & ~alloc_full) != '0);

  // Derived entry state
  always_comb begin
    for (int entry = 0; entry < WR_ENTRIES; entry++) begin
      logic write_ready;
      logic fill_ready;
      wr_load[entry] = alloc_valid && wr_first_free[entry];
      wr_issue_onehot[entry] = issue_valid && (issue_index == WR_IDX_W'(entry));
      wr_pick_onehot[entry] = pick_valid && (pick_index == WR_IDX_W'(entry));
      wr_fill_pick_onehot[entry] = pick_fill_valid && (pick_index == WR_IDX_W'(entry));
      wr_merge_onehot[entry] = merge_valid && (merge_index == WR_IDX_W'(entry));
      wr_fill_onehot[entry] = fill_done_valid && (fill_done_index == WR_IDX_W'(entry));
      wr_copy_onehot[entry] = copy_start_valid && (copy_start_index == WR_IDX_W'(entry));
      wr_pin_up[entry] = pin_claim[entry] && !wr_pick_onehot[entry];
      wr_pin_down[entry] = pin_dec_valid && (pin_dec_index == WR_IDX_W'(entry));
      wr_war_down[entry] = war_dec_valid && (war_dec_index == WR_IDX_W'(entry));
      wr_pinned[entry] = (wr_pin_count[entry] != '0);
      wr_war_wait[entry] = (wr_war_count[entry] != '0);
      wr_complete[entry] = wr_filled[entry] || (&wr_full[entry]);
      wr_needs_fill[entry]   = wr_alloc[entry] && !wr_filled[entry] &&
                               (((wr_written[entry] & ~wr_full[entry]) != '0) ||
                                (wr_pinned[entry] && !(&wr_full[entry])));
      wr_retire[entry]       = wr_alloc[entry] && (wr_issued[entry] || wr_issue_onehot[entry]) &&
                               !wr_pinned[entry];
      wr_row[entry] = wr_addr[entry].row;
      wr_line_eq[entry] = (wr_addr[entry] == enq_addr);
      write_ready = !wr_needs_fill[entry] && !entry_hold[entry] && !wr_war_wait[entry];
      fill_ready = wr_needs_fill[entry] && entry_fill_ready[entry];
      wr_schedulable[entry] = wr_alloc[entry] && !wr_issued[entry] && !wr_picked[entry] &&
                              !wr_waw[entry] && (write_ready || fill_ready);
    end
  end

  assign wr_alloc_next = (wr_alloc & ~wr_retire) | wr_load;
  assign alloc_bank = lmc_bank_index(
      cfg_merged ? '0 : enq_addr.layer, {enq_addr.bank_group, enq_addr.bank}
  );

  // Age and view flags of the next cycle. An entry leaves the view for the
  // cycle after any event that can change its candidacy or its fill flag.
  always_comb begin
    for (int entry = 0; entry < WR_ENTRIES; entry++) begin
      if (wr_load[entry]) begin
        wr_age_next[entry]        = alloc_age;
        wr_view_valid_next[entry] = !alloc_waw && !alloc_partial && !alloc_war_any;
      end else begin
        wr_age_next[entry]        = (wr_age[entry] != '0) ? wr_age[entry] - 12'd1 : '0;
        wr_view_valid_next[entry] = wr_schedulable[entry] && !wr_pick_onehot[entry] &&
                                    !wr_fill_pick_onehot[entry] &&
                                    !wr_issue_onehot[entry] && !wr_merge_onehot[entry] &&
                                    !wr_fill_onehot[entry] && !wr_copy_onehot[entry] &&
                                    !pin_claim[entry] && !wr_pin_down[entry];
      end
    end
  end

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_alloc      <= '0;
      wr_picked     <= '0;
      wr_issued     <= '0;
      wr_newest     <= '0;
      wr_closed     <= '0;
      wr_waw        <= '0;
      wr_waw_index  <= '0;
      wr_waw_ready  <= '0;
      wr_filled     <= '0;
      wr_strb       <= '0;
      wr_written    <= '0;
      wr_full       <= '0;
      wr_poison     <= '0;
      wr_pin_count  <= '0;
      wr_war_count  <= '0;
      wr_qos_high   <= '0;
      wr_age        <= '0;
      wr_view_valid <= '0;
      wr_view_fill  <= '0;
      wr_past_cap   <= '0;
      wr_due        <= '0;
    end else begin
      wr_alloc      <= wr_alloc_next;
      wr_view_valid <= wr_view_valid_next;
      for (int entry = 0; entry < WR_ENTRIES; entry++) begin
        wr_age[entry] <= wr_age_next[entry];
        wr_view_fill[entry] <= wr_load[entry] ? alloc_partial : wr_needs_fill[entry];
        wr_past_cap[entry] <= wr_load[entry] ? alloc_past_cap : (wr_age[entry] <= 12'd1);
        wr_due[entry] <= (wr_load[entry] ||
                          (wr_alloc[entry] && !wr_issued[entry] && !wr_picked[entry] &&
                           !wr_pick_onehot[entry] && !wr_issue_onehot[entry])) &&
                         (wr_load[entry] ? alloc_due : (wr_age_next[entry] <= cfg_due_window));
        if (wr_load[entry]) begin
          wr_picked[entry]    <= 1'b0;
          wr_issued[entry]    <= 1'b0;
          wr_newest[entry]    <= 1'b1;
          wr_closed[entry]    <= 1'b0;
          wr_waw[entry]       <= alloc_waw;
          wr_waw_index[entry] <= alloc_waw_index;
          wr_waw_ready[entry] <= alloc_waw_ready;
          wr_filled[entry]    <= 1'b0;
          wr_strb[entry]      <= alloc_strb;
          wr_written[entry]   <= alloc_any;
          wr_full[entry]      <= alloc_full;
          wr_poison[entry]    <= alloc_poison & alloc_any;
          wr_pin_count[entry] <= '0;
          wr_war_count[entry] <= alloc_war_count;
          wr_qos_high[entry]  <= alloc_qos_high;
        end else begin
          // Selection closes the entry, issue ends its write
          if (wr_pick_onehot[entry]) begin
            wr_picked[entry] <= 1'b1;
          end
          if (wr_issue_onehot[entry]) begin
            wr_issued[entry] <= 1'b1;
          end
          if (alloc_supersede[entry]) begin
            wr_newest[entry] <= 1'b0;
          end

          // A forward or a chance of selection closes the entry to merging for good
          if (pin_claim[entry] || (wr_alloc[entry] && sched_closed[entry])) begin
            wr_closed[entry] <= 1'b1;
          end

          // Ordering behind the previous entry of the line
          if (issue_valid && wr_waw[entry] && (wr_waw_index[entry] == issue_index)) begin
            wr_waw[entry] <= 1'b0;
          end
          if (fill_done_valid && wr_waw[entry] && (wr_waw_index[entry] == fill_done_index)) begin
            wr_waw_ready[entry] <= 1'b1;
          end

          // Merge strobes and poison word by word
          if (wr_merge_onehot[entry]) begin
            wr_strb[entry]     <= wr_strb[entry] | merge_strb;
            wr_written[entry]  <= wr_written[entry] | merge_any;
            wr_full[entry]     <= wr_full[entry] | merge_full;
            wr_qos_high[entry] <= wr_qos_high[entry] | merge_qos_high;
            for (int word = 0; word < LMC_WORDS; word++) begin
              if (merge_full[word]) begin
                wr_poison[entry][word] <= merge_poison[word];
              end else if (merge_any[word]) begin
                wr_poison[entry][word] <= wr_poison[entry][word] | merge_poison[word];
              end
            end
          end

          // The stored word is only known after the fill, so its poison
          // reaches every word that no single write has covered
          if (wr_fill_onehot[entry]) begin
            wr_filled[entry] <= 1'b1;
            wr_poison[entry] <= wr_poison[entry] | (fill_done_bad & ~wr_full[entry]);
          end

          // Count forwards that pin the entry and reads it waits for
          if (wr_pin_up[entry] && !wr_pin_down[entry]) begin
            wr_pin_count[entry] <= wr_pin_count[entry] + COUNT_W'(1);
          end else if (!wr_pin_up[entry] && wr_pin_down[entry]) begin
            wr_pin_count[entry] <= wr_pin_count[entry] - COUNT_W'(1);
          end
          if (wr_war_down[entry]) begin
            wr_war_count[entry] <= wr_war_count[entry] - COUNT_W'(1);
          end
        end
      end
    end
  end

  // Address and bank, written only at allocation
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < WR_ENTRIES; entry++) begin
      if (wr_load[entry]) begin
        wr_addr[entry] <= enq_addr;
        wr_bank[entry] <= alloc_bank;
      end
    end
  end

  // Row state of every entry
  lmc_queue_row_track #(
      .ENTRIES(WR_ENTRIES)
  ) u_row_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_merged   (cfg_merged),
      .load         (wr_load),
      .load_state   (alloc_row_state),
      .load_bank    (alloc_bank),
      .load_row     (enq_addr.row),
      .entry_bank   (wr_bank),
      .entry_row    (wr_row),
      .sched_all_cmd(sched_all_cmd),
      .row_state    (wr_row_state)
  );

  // Age order
  lmc_queue_age_matrix #(
      .ENTRIES(WR_ENTRIES)
  ) u_age (
      .clk    (clk),
      .rst_n  (rst_n),
      .alloc_q(wr_alloc),
      .load   (wr_load),
      .older  (queue_sched_wr_older)
  );

  // Scheduler view, every field a register
  always_comb begin
    for (int entry = 0; entry < WR_ENTRIES; entry++) begin
      queue_sched_wr_ent[entry].valid     = wr_view_valid[entry];
      queue_sched_wr_ent[entry].fill      = wr_view_fill[entry];
      queue_sched_wr_ent[entry].bank      = wr_bank[entry];
      queue_sched_wr_ent[entry].row       = wr_addr[entry].row;
      queue_sched_wr_ent[entry].col       = wr_addr[entry].col;
      queue_sched_wr_ent[entry].row_state = wr_row_state[entry];
      queue_sched_wr_ent[entry].qos_high  = wr_qos_high[entry];
      queue_sched_wr_ent[entry].past_cap  = wr_past_cap[entry];
    end
  end

  assign queue_sched_wr_due = wr_due;

endmodule

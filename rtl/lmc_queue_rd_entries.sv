// Read queue entries

module lmc_queue_rd_entries
  import lmc_pkg::*;
#(
    parameter  int unsigned RD_ENTRIES = LMC_RD_ENTRIES,
    parameter  int unsigned WR_ENTRIES = LMC_WR_ENTRIES,
    localparam int unsigned RD_IDX_W   = (RD_ENTRIES > 1) ? $clog2(RD_ENTRIES) : 1,
    localparam int unsigned WR_IDX_W   = (WR_ENTRIES > 1) ? $clog2(WR_ENTRIES) : 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        cfg_merged,
    input logic [11:0] cfg_due_window,

    // Enqueue compare address
    input  lmc_dram_addr_t                  enq_addr,
    output logic           [RD_ENTRIES-1:0] rd_line_eq,

    // Allocation of the registered free entry
    input  logic                            alloc_valid,
    input  logic                            alloc_fwd,
    input  logic                            alloc_drop,
    input  logic           [  WR_IDX_W-1:0] alloc_link,
    input  logic                            alloc_src_ready,
    input  lmc_ret_tag_t                    alloc_tag,
    input  logic                            alloc_qos_high,
    input  logic           [          11:0] alloc_age,
    input  logic                            alloc_past_cap,
    input  logic                            alloc_due,
    input  lmc_row_state_e                  alloc_row_state,
    output logic           [RD_ENTRIES-1:0] rd_first_free,
    output logic           [  RD_IDX_W-1:0] rd_free_index,
    output logic                            rd_free_valid,
    output logic                            rd_free_valid_next,

    // Write-after-read links set by a new write entry
    input logic [RD_ENTRIES-1:0] war_set,
    input logic [  WR_IDX_W-1:0] war_link,

    // Forward source completed
    input logic                src_done_valid,
    input logic [WR_IDX_W-1:0] src_done_index,

    // Pick, issue and forward retire
    input logic                pick_valid,
    input logic                pick_fast,
    input logic [RD_IDX_W-1:0] pick_index,
    input logic                issue_valid,
    input logic [RD_IDX_W-1:0] issue_index,
    input logic                fwd_retire_valid,
    input logic [RD_IDX_W-1:0] fwd_retire_index,

    // Issued commands for row tracking
    input lmc_cmd_issue_t sched_all_cmd,

    // Entry state
    output logic         [RD_ENTRIES-1:0]               rd_alloc,
    output logic         [RD_ENTRIES-1:0]               rd_fwd,
    output logic         [RD_ENTRIES-1:0]               rd_drop,
    output logic         [RD_ENTRIES-1:0]               rd_picked,
    output logic         [RD_ENTRIES-1:0]               rd_war,
    output logic         [RD_ENTRIES-1:0]               rd_src_ready,
    output logic         [RD_ENTRIES-1:0][WR_IDX_W-1:0] rd_link,
    output lmc_ret_tag_t [RD_ENTRIES-1:0]               rd_tag,

    // Scheduler view
    output lmc_sched_ent_t [RD_ENTRIES-1:0]                 queue_sched_rd_ent,
    output logic           [RD_ENTRIES-1:0]                 queue_sched_rd_due,
    output logic           [RD_ENTRIES-1:0][RD_ENTRIES-1:0] queue_sched_rd_older
);

  lmc_dram_addr_t [    RD_ENTRIES-1:0]                     rd_addr;
  logic           [    RD_ENTRIES-1:0]                     rd_qos_high;
  logic           [    RD_ENTRIES-1:0][              11:0] rd_age;
  logic           [    RD_ENTRIES-1:0][              11:0] rd_age_next;
  logic           [    RD_ENTRIES-1:0][LMC_BANK_IDX_W-1:0] rd_bank;
  logic           [    RD_ENTRIES-1:0][     LMC_ROW_W-1:0] rd_row;
  lmc_row_state_e [    RD_ENTRIES-1:0]                     rd_row_state;
  logic           [    RD_ENTRIES-1:0]                     rd_load;
  logic           [    RD_ENTRIES-1:0]                     rd_alloc_next;
  logic           [    RD_ENTRIES-1:0]                     rd_retire;
  logic           [    RD_ENTRIES-1:0]                     rd_pick_onehot;
  logic           [    RD_ENTRIES-1:0]                     rd_view_valid;
  logic           [    RD_ENTRIES-1:0]                     rd_view_valid_next;
  logic           [    RD_ENTRIES-1:0]                     rd_past_cap;
  logic           [    RD_ENTRIES-1:0]                     rd_due;
  logic           [LMC_BANK_IDX_W-1:0]                     alloc_bank;
  logic           [    RD_ENTRIES-1:0]                     free_now;
  logic           [    RD_ENTRIES-1:0]                     free_after;
  logic           [    RD_ENTRIES-1:0]                     first_now;
  logic           [    RD_ENTRIES-1:0]                     first_after;
  logic           [      RD_IDX_W-1:0]                     free_index_next;
  logic                                                    alloc_fast;

  // Decode the registered free entry
  always_comb begin
    for (int entry = 0; entry < RD_ENTRIES; entry++) begin
      rd_first_free[entry] = rd_free_valid && (rd_free_index == RD_IDX_W'(entry));
    end
  end

  // Find the next free entry a cycle ahead. Entries freed in this cycle are
  // found one cycle later, which keeps retire decode off this search.
  assign free_now    = ~rd_alloc;
  assign free_after  = ~rd_alloc & ~rd_first_free;
  assign first_now   = RD_ENTRIES'(lmc_lowest_one(LMC_SEARCH_W'(free_now)));
  assign first_after = RD_ENTRIES'(lmc_lowest_one(LMC_SEARCH_W'(free_after)));

  always_comb begin
    logic [RD_ENTRIES-1:0] first;
    first           = alloc_valid ? first_after : first_now;
    free_index_next = RD_IDX_W'(lmc_onehot_index(LMC_SEARCH_W'(first)));
    rd_free_valid_next = (first != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_free_index <= '0;
      rd_free_valid <= 1'b1;
    end else begin
      rd_free_index <= free_index_next;
      rd_free_valid <= rd_free_valid_next;
    end
  end

  // Decode allocation, pick and retire
  assign alloc_fast = pick_valid && pick_fast;

  always_comb begin
    for (int entry = 0; entry < RD_ENTRIES; entry++) begin
      rd_load[entry] = alloc_valid && rd_first_free[entry];
      rd_pick_onehot[entry] = pick_valid && !pick_fast && (pick_index == RD_IDX_W'(entry));
      rd_retire[entry]      = (issue_valid && (issue_index == RD_IDX_W'(entry))) ||
                              (fwd_retire_valid && (fwd_retire_index == RD_IDX_W'(entry)));
    end
  end

  assign rd_alloc_next = (rd_alloc & ~rd_retire) | rd_load;

  // Compare every entry with the enqueue address
  always_comb begin
    for (int entry = 0; entry < RD_ENTRIES; entry++) begin
      rd_line_eq[entry] = (rd_addr[entry] == enq_addr);
      rd_row[entry]     = rd_addr[entry].row;
    end
  end

  assign alloc_bank = lmc_bank_index(
      cfg_merged ? '0 : enq_addr.layer, {enq_addr.bank_group, enq_addr.bank}
  );

  // Age and view flags of the next cycle
  always_comb begin
    for (int entry = 0; entry < RD_ENTRIES; entry++) begin
      if (rd_load[entry]) begin
        rd_age_next[entry]        = alloc_age;
        rd_view_valid_next[entry] = !alloc_fwd && !alloc_drop && !alloc_fast;
      end else begin
        rd_age_next[entry]        = (rd_age[entry] != '0) ? rd_age[entry] - 12'd1 : '0;
        rd_view_valid_next[entry] = rd_alloc[entry] && !rd_fwd[entry] && !rd_drop[entry] &&
                                    !rd_picked[entry] && !rd_pick_onehot[entry] &&
                                    !rd_retire[entry];
      end
    end
  end

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_alloc      <= '0;
      rd_fwd        <= '0;
      rd_drop       <= '0;
      rd_picked     <= '0;
      rd_war        <= '0;
      rd_src_ready  <= '0;
      rd_link       <= '0;
      rd_age        <= '0;
      rd_view_valid <= '0;
      rd_past_cap   <= '0;
      rd_due        <= '0;
    end else begin
      rd_alloc      <= rd_alloc_next;
      rd_view_valid <= rd_view_valid_next;
      for (int entry = 0; entry < RD_ENTRIES; entry++) begin
        rd_age[entry] <= rd_age_next[entry];
        rd_past_cap[entry] <= rd_load[entry] ? alloc_past_cap : (rd_age[entry] <= 12'd1);
        rd_due[entry] <= rd_view_valid_next[entry] &&
                         (rd_load[entry] ? alloc_due : (rd_age_next[entry] <= cfg_due_window));
        if (rd_load[entry]) begin
          rd_fwd[entry]       <= alloc_fwd;
          rd_drop[entry]      <= alloc_drop;
          rd_picked[entry]    <= alloc_fast;
          rd_war[entry]       <= 1'b0;
          rd_src_ready[entry] <= alloc_src_ready;
          rd_link[entry]      <= alloc_link;
        end else begin
          if (rd_pick_onehot[entry]) begin
            rd_picked[entry] <= 1'b1;
          end
          if (war_set[entry]) begin
            rd_war[entry]  <= 1'b1;
            rd_link[entry] <= war_link;
          end
          if (src_done_valid && rd_fwd[entry] && (rd_link[entry] == src_done_index)) begin
            rd_src_ready[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // Request fields, written only at allocation
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < RD_ENTRIES; entry++) begin
      if (rd_load[entry]) begin
        rd_addr[entry]     <= enq_addr;
        rd_bank[entry]     <= alloc_bank;
        rd_tag[entry]      <= alloc_tag;
        rd_qos_high[entry] <= alloc_qos_high;
      end
    end
  end

  // Row state of every entry
  lmc_queue_row_track #(
      .ENTRIES(RD_ENTRIES)
  ) u_row_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_merged   (cfg_merged),
      .load         (rd_load),
      .load_state   (alloc_row_state),
      .load_bank    (alloc_bank),
      .load_row     (enq_addr.row),
      .entry_bank   (rd_bank),
      .entry_row    (rd_row),
      .sched_all_cmd(sched_all_cmd),
      .row_state    (rd_row_state)
  );

  // Age order
  lmc_queue_age_matrix #(
      .ENTRIES(RD_ENTRIES)
  ) u_age (
      .clk    (clk),
      .rst_n  (rst_n),
      .alloc_q(rd_alloc),
      .load   (rd_load),
      .older  (queue_sched_rd_older)
  );

  // Scheduler view, every field a register
  always_comb begin
    for (int entry = 0; entry < RD_ENTRIES; entry++) begin
      queue_sched_rd_ent[entry].valid     = rd_view_valid[entry];
      queue_sched_rd_ent[entry].fill      = 1'b0;
      queue_sched_rd_ent[entry].bank      = rd_bank[entry];
      queue_sched_rd_ent[entry].row       = rd_addr[entry].row;
      queue_sched_rd_ent[entry].col       = rd_addr[entry].col;
      queue_sched_rd_ent[entry].row_state = rd_row_state[entry];
      queue_sched_rd_ent[entry].qos_high  = rd_qos_high[entry];
      queue_sched_rd_ent[entry].past_cap  = rd_past_cap[entry];
    end
  end

  assign queue_sched_rd_due = rd_due;

endmodule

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
    input logic [11:0] cfg_age_cap,
    input logic [11:0] cfg_due_window,
    input logic        cfg_cap_zero,
    input logic        cfg_cap_due,

    // Enqueue compare address
    input  lmc_dram_addr_t                  enq_addr,
    input  lmc_dram_addr_t                  view_addr,
    output logic           [RD_ENTRIES-1:0] rd_line_eq,

    // Allocation of the first free entry
    input  logic                            alloc_valid,
    input  logic                            alloc_view_load,
    input  logic                            alloc_view_valid,
    input  logic                            alloc_fwd,
    input  logic                            alloc_drop,
    input  logic           [  WR_IDX_W-1:0] alloc_link,
    input  logic                            alloc_src_ready,
    input  lmc_ret_tag_t                    alloc_tag,
    input  logic                            alloc_qos_high,
    input  lmc_row_state_e                  alloc_row_state,
    output logic           [RD_ENTRIES-1:0] rd_first_free,

    // Write-after-read links set by a new write entry
    input logic [RD_ENTRIES-1:0] war_set,
    input logic [  WR_IDX_W-1:0] war_link,

    // Forward source completed
    input logic                src_done_valid,
    input logic [WR_IDX_W-1:0] src_done_index,

    // Pick, issue and forward retire
    input logic                pick_valid,
    input logic [RD_IDX_W-1:0] pick_index,
    input logic                issue_valid,
    input logic [RD_IDX_W-1:0] issue_index,
    input logic                fwd_retire_valid,
    input logic [RD_IDX_W-1:0] fwd_retire_index,

    // Issued commands for row tracking
    input lmc_cmd_issue_t sched_all_cmd,

    // Entry state
    output logic         [RD_ENTRIES-1:0]               rd_alloc,
    output logic         [RD_ENTRIES-1:0]               rd_alloc_next,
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
  logic           [    RD_ENTRIES-1:0][LMC_BANK_IDX_W-1:0] rd_bank;
  logic           [    RD_ENTRIES-1:0][     LMC_ROW_W-1:0] rd_row;
  lmc_row_state_e [    RD_ENTRIES-1:0]                     rd_row_state;
  logic           [    RD_ENTRIES-1:0]                     rd_load;
  logic           [    RD_ENTRIES-1:0]                     rd_retire;
  logic           [    RD_ENTRIES-1:0]                     rd_pick_onehot;
  logic           [LMC_BANK_IDX_W-1:0]                     alloc_bank;
  logic           [LMC_BANK_IDX_W-1:0]                     view_bank;

  // Find the first free entry
  always_comb begin
    logic [RD_ENTRIES-1:0] free;
    free          = ~rd_alloc;
    rd_first_free = free & ~(free - RD_ENTRIES'(1));
  end

  // Decode allocation, pick and retire
  always_comb begin
    for (int entry = 0; entry < RD_ENTRIES; entry++) begin
      rd_load[entry] = alloc_valid && rd_first_free[entry];
      rd_pick_onehot[entry] = pick_valid && (pick_index == RD_IDX_W'(entry));
      rd_retire[entry]      = (issue_valid && (issue_index == RD_IDX_W'(entry))) ||
                              (fwd_retire_valid && (fwd_retire_index == RD_IDX_W'(entry)));
    end
  end

  assign rd_alloc_next = (rd_alloc & ~rd_retire) | rd_load;

  // Compare every entry with the enqueue address
  always_comb begin
    for (int entry = 0; entry < RD_ENTRIES; entry++) begin
      rd_line_eq[entry] = (rd_addr[entry] == enq_addr);
      rd_bank[entry] = lmc_bank_index(cfg_merged ? '0 : rd_addr[entry].layer,
                                      {rd_addr[entry].bank_group, rd_addr[entry].bank});
      rd_row[entry] = rd_addr[entry].row;
    end
  end

  assign alloc_bank = lmc_bank_index(
      cfg_merged ? '0 : enq_addr.layer, {enq_addr.bank_group, enq_addr.bank}
  );
  assign view_bank = lmc_bank_index(
      cfg_merged ? '0 : view_addr.layer, {view_addr.bank_group, view_addr.bank}
  );

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_alloc     <= '0;
      rd_fwd       <= '0;
      rd_drop      <= '0;
      rd_picked    <= '0;
      rd_war       <= '0;
      rd_src_ready <= '0;
      rd_link      <= '0;
      rd_age       <= '0;
    end else begin
      rd_alloc <= rd_alloc_next;
      for (int entry = 0; entry < RD_ENTRIES; entry++) begin
        if (rd_load[entry]) begin
          rd_fwd[entry]       <= alloc_fwd;
          rd_drop[entry]      <= alloc_drop;
          rd_picked[entry]    <= rd_pick_onehot[entry];
          rd_war[entry]       <= 1'b0;
          rd_src_ready[entry] <= alloc_src_ready;
          rd_link[entry]      <= alloc_link;
          rd_age[entry]       <= cfg_age_cap;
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
          if (rd_age[entry] != '0) begin
            rd_age[entry] <= rd_age[entry] - 12'd1;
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
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc_q   (rd_alloc),
      .alloc_next(rd_alloc_next),
      .older     (queue_sched_rd_older)
  );

  // Scheduler view, with the entry being allocated shown in its own cycle.
  // The fields of the first free entry always show the request port, since
  // they mean nothing while that entry is invalid, and only valid waits for
  // the allocation decision.
  always_comb begin
    for (int entry = 0; entry < RD_ENTRIES; entry++) begin
      lmc_sched_ent_t view;
      view.fill = 1'b0;
      if (rd_first_free[entry]) begin
        view.valid     = alloc_view_load && alloc_view_valid;
        view.bank      = view_bank;
        view.row       = view_addr.row;
        view.col       = view_addr.col;
        view.row_state = alloc_row_state;
        view.qos_high  = alloc_qos_high;
        view.past_cap  = cfg_cap_zero;
        queue_sched_rd_due[entry] = view.valid && cfg_cap_due;
      end else begin
        view.valid     = rd_alloc[entry] && !rd_fwd[entry] && !rd_drop[entry] && !rd_picked[entry];
        view.bank      = rd_bank[entry];
        view.row       = rd_addr[entry].row;
        view.col       = rd_addr[entry].col;
        view.row_state = rd_row_state[entry];
        view.qos_high  = rd_qos_high[entry];
        view.past_cap  = (rd_age[entry] == '0);
        queue_sched_rd_due[entry] = view.valid && (rd_age[entry] <= cfg_due_window);
      end
      queue_sched_rd_ent[entry] = view;
    end
  end

endmodule

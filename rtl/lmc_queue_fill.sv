// Fill holding lines

module lmc_queue_fill
  import lmc_pkg::*;
#(
    parameter int unsigned WR_ENTRIES = LMC_WR_ENTRIES,
    parameter int unsigned FILL_LINES = 4,
    localparam int unsigned WR_IDX_W  = (WR_ENTRIES > 1) ? $clog2(WR_ENTRIES) : 1,
    localparam int unsigned HOLD_W    = (FILL_LINES > 1) ? $clog2(FILL_LINES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Write entry state
    input logic [WR_ENTRIES-1:0]                         wr_needs_fill,
    input logic [WR_ENTRIES-1:0]                         wr_waw,
    input logic [WR_ENTRIES-1:0][          WR_IDX_W-1:0] wr_waw_index,
    input logic [WR_ENTRIES-1:0]                         wr_waw_ready,
    input logic [WR_ENTRIES-1:0][LMC_AXI_STRB_WIDTH-1:0] wr_strb,
    input logic [WR_ENTRIES-1:0][         LMC_WORDS-1:0] wr_full,
    input logic [WR_ENTRIES-1:0][         LMC_WORDS-1:0] wr_poison,

    // Holding line state per entry
    output logic [WR_ENTRIES-1:0]             entry_hold,
    output logic [WR_ENTRIES-1:0]             entry_fill_ready,
    output logic [WR_ENTRIES-1:0][HOLD_W-1:0] entry_line,

    // Fill read selected and completed
    input logic                       pick_valid,
    input logic        [WR_IDX_W-1:0] pick_index,
    // verilator lint_off UNUSEDSIGNAL
    // Only the data and the uncorrectable words are taken
    input lmc_rd_cpl_t                slot_all_cpl,
    // verilator lint_on UNUSEDSIGNAL

    // Copy from an older complete entry through read port B
    output logic                     copy_request,
    output logic [     WR_IDX_W-1:0] copy_source,
    output logic [     WR_IDX_W-1:0] copy_owner,
    input  logic                     copy_grant,
    input  logic [LMC_LINE_BITS-1:0] portb_data_m1,

    // Merge of a returned line into its entry
    output logic                          merge_request,
    input  logic                          merge_grant,
    output logic                          fill_write_valid,
    output logic [          WR_IDX_W-1:0] fill_write_line,
    output logic [         LMC_WORDS-1:0] fill_write_words,
    output logic [LMC_AXI_STRB_WIDTH-1:0] fill_write_keep,
    output logic [     LMC_LINE_BITS-1:0] fill_data_m1,
    output logic                          fill_done_valid,
    output logic [          WR_IDX_W-1:0] fill_done_index,
    output logic [         LMC_WORDS-1:0] fill_done_bad,

    // Occupancy
    output logic hold_busy,
    output logic hold_busy_next,
    output logic merge_pending_next
);

  localparam int unsigned BYTES_PER_WORD = LMC_AXI_STRB_WIDTH / LMC_WORDS;

  typedef enum logic [2:0] {
    HOLD_FREE  = 3'd0,
    HOLD_RESV  = 3'd1,
    HOLD_READ  = 3'd2,
    HOLD_COPY  = 3'd3,
    HOLD_DATA  = 3'd4,
    HOLD_MERGE = 3'd5
  } hold_state_e;

  hold_state_e [FILL_LINES-1:0]                    hold_state;
  hold_state_e [FILL_LINES-1:0]                    hold_state_next;
  logic        [FILL_LINES-1:0][     WR_IDX_W-1:0] hold_owner;
  logic        [FILL_LINES-1:0][    LMC_WORDS-1:0] hold_bad;
  logic        [FILL_LINES-1:0][LMC_LINE_BITS-1:0] hold_data;

  logic        [WR_ENTRIES-1:0]                    reserve_request;
  logic        [WR_ENTRIES-1:0]                    reserve_grant;
  logic                                            reserve_any;
  logic        [  WR_IDX_W-1:0]                    reserve_entry;
  logic        [FILL_LINES-1:0]                    line_free;
  logic        [FILL_LINES-1:0]                    line_first_free;
  logic        [    HOLD_W-1:0]                    line_free_index;
  logic                                            reserve_valid;

  logic        [FILL_LINES-1:0]                    copy_candidate;
  logic        [    HOLD_W-1:0]                    copy_line;
  logic        [FILL_LINES-1:0]                    merge_candidate;
  logic        [FILL_LINES-1:0]                    copy_first;
  logic        [FILL_LINES-1:0]                    merge_first;
  logic        [  WR_IDX_W-1:0]                    merge_owner;
  logic        [    HOLD_W-1:0]                    merge_line;
  logic        [    HOLD_W-1:0]                    copy_line_m1;
  logic        [ LMC_WORDS-1:0]                    copy_bad_m1;
  logic                                            copy_m1;
  logic        [    HOLD_W-1:0]                    merge_line_m1;
  logic                                            fill_return;
  logic        [    HOLD_W-1:0]                    fill_return_line;

  // Map entries to their holding lines
  always_comb begin
    entry_hold       = '0;
    entry_fill_ready = '0;
    entry_line       = '0;
    for (int line = 0; line < FILL_LINES; line++) begin
      if (hold_state[line] != HOLD_FREE) begin
        entry_hold[hold_owner[line]] = 1'b1;
        entry_line[hold_owner[line]] = HOLD_W'(line);
      end
      if (hold_state[line] == HOLD_RESV) begin
        entry_fill_ready[hold_owner[line]] = 1'b1;
      end
    end
  end

  // Reserve a free line for one entry per cycle. An entry behind an older
  // entry of its line reserves only once that entry is complete.
  always_comb begin
    for (int entry = 0; entry < WR_ENTRIES; entry++) begin
      reserve_request[entry] = wr_needs_fill[entry] && !entry_hold[entry] &&
                               (!wr_waw[entry] || wr_waw_ready[entry]);
    end
  end

  lmc_queue_rr_arbiter #(
      .WIDTH(WR_ENTRIES)
  ) u_reserve_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (reserve_request),
      .advance    (reserve_valid),
      .grant      (reserve_grant),
      .grant_valid(reserve_any)
  );

  // Encode the one-hot grant and the lowest free line by AND-OR
  always_comb begin
    reserve_entry = WR_IDX_W'(lmc_onehot_index(LMC_SEARCH_W'(reserve_grant)));
    for (int line = 0; line < FILL_LINES; line++) begin
      line_free[line] = (hold_state[line] == HOLD_FREE);
    end
    line_first_free = FILL_LINES'(lmc_lowest_one(LMC_SEARCH_W'(line_free)));
    line_free_index = HOLD_W'(lmc_onehot_index(LMC_SEARCH_W'(line_first_free)));
  end

  assign reserve_valid = reserve_any && (line_free != '0);

  // Choose a copy and a merge, lowest line first
  always_comb begin
    for (int line = 0; line < FILL_LINES; line++) begin
      copy_candidate[line]  = (hold_state[line] == HOLD_RESV) && wr_waw[hold_owner[line]] &&
                              wr_needs_fill[hold_owner[line]];
      merge_candidate[line] = (hold_state[line] == HOLD_DATA);
    end
    copy_first  = copy_candidate & ~(copy_candidate - FILL_LINES'(1));
    merge_first = merge_candidate & ~(merge_candidate - FILL_LINES'(1));
    copy_line   = '0;
    merge_line  = '0;
    copy_owner  = '0;
    merge_owner = '0;
    for (int line = 0; line < FILL_LINES; line++) begin
      copy_line   |= copy_first[line] ? HOLD_W'(line) : '0;
      merge_line  |= merge_first[line] ? HOLD_W'(line) : '0;
      copy_owner  |= copy_first[line] ? hold_owner[line] : '0;
      merge_owner |= merge_first[line] ? hold_owner[line] : '0;
    end
  end

  assign copy_request     = (copy_candidate != '0);
  assign copy_source      = wr_waw_index[copy_owner];
  assign merge_request    = (merge_candidate != '0);

  assign fill_return      = slot_all_cpl.valid && (slot_all_cpl.tag.kind == LMC_RET_FILL);
  assign fill_return_line = slot_all_cpl.tag.index[HOLD_W-1:0];

  // Line state
  always_comb begin
    hold_state_next = hold_state;
    for (int line = 0; line < FILL_LINES; line++) begin
      case (hold_state[line])
        HOLD_RESV: begin
          if (!wr_needs_fill[hold_owner[line]]) begin
            hold_state_next[line] = HOLD_FREE;
          end else if (pick_valid && (pick_index == hold_owner[line])) begin
            hold_state_next[line] = HOLD_READ;
          end else if (copy_grant && (copy_line == HOLD_W'(line))) begin
            hold_state_next[line] = HOLD_COPY;
          end
        end
        HOLD_READ: begin
          if (fill_return && (fill_return_line == HOLD_W'(line))) begin
            hold_state_next[line] = HOLD_DATA;
          end
        end
        HOLD_COPY: begin
          hold_state_next[line] = HOLD_DATA;
        end
        HOLD_DATA: begin
          if (merge_grant && (merge_line == HOLD_W'(line))) begin
            hold_state_next[line] = HOLD_MERGE;
          end
        end
        HOLD_MERGE: begin
          hold_state_next[line] = HOLD_FREE;
        end
        default: begin
          if (reserve_valid && line_first_free[line]) begin
            hold_state_next[line] = HOLD_RESV;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_state   <= {FILL_LINES{HOLD_FREE}};
      hold_owner   <= '0;
      copy_m1      <= 1'b0;
      copy_line_m1 <= '0;
      copy_bad_m1  <= '0;
    end else begin
      hold_state <= hold_state_next;
      copy_m1    <= copy_grant;
      if (reserve_valid) begin
        hold_owner[line_free_index] <= reserve_entry;
      end
      if (copy_grant) begin
        copy_line_m1 <= copy_line;
        copy_bad_m1  <= wr_poison[copy_source];
      end
    end
  end

  // Line data from the slot engine or from the older entry
  //
  // A missing beat already marks its own two words uncorrectable, so the PHY
  // error flag is not spread over the rest of the line.
  always_ff @(posedge clk) begin
    for (int line = 0; line < FILL_LINES; line++) begin
      if (fill_return && (fill_return_line == HOLD_W'(line)) && (hold_state[line] == HOLD_READ)) begin
        hold_data[line] <= slot_all_cpl.data;
        hold_bad[line]  <= slot_all_cpl.uncorrectable;
      end
      if (copy_m1 && (copy_line_m1 == HOLD_W'(line))) begin
        hold_data[line] <= portb_data_m1;
        hold_bad[line]  <= copy_bad_m1;
      end
    end
  end

  // Merge the line under the entry's own strobes
  always_comb begin
    logic [WR_IDX_W-1:0] owner;
    owner            = merge_owner;
    fill_write_valid = merge_grant;
    fill_write_line  = owner;
    fill_write_keep  = wr_strb[owner];
    for (int word = 0; word < LMC_WORDS; word++) begin
      fill_write_words[word] = !(&wr_strb[owner][word*BYTES_PER_WORD+:BYTES_PER_WORD]);
    end
    fill_done_valid = merge_grant;
    fill_done_index = owner;
    fill_done_bad   = '0;
    for (int line = 0; line < FILL_LINES; line++) begin
      fill_done_bad |= merge_first[line] ? hold_bad[line] : '0;
    end
    fill_done_bad &= ~wr_full[owner];
  end

  always_ff @(posedge clk) begin
    if (merge_grant) begin
      merge_line_m1 <= merge_line;
    end
  end

  assign fill_data_m1 = hold_data[merge_line_m1];

  // A merge waits for a cycle without enqueue, so ready drops meanwhile.
  // Both flags are decoded from the present state rather than from the next
  // one, because a fill pick only moves a line between two busy states and
  // must stay off the ready path.
  always_comb begin
    merge_pending_next = 1'b0;
    hold_busy          = 1'b0;
    hold_busy_next     = 1'b0;
    for (int line = 0; line < FILL_LINES; line++) begin
      logic data_next;
      logic busy_next;
      data_next = ((hold_state[line] == HOLD_DATA) &&
                   !(merge_grant && (merge_line == HOLD_W'(line)))) ||
                  (hold_state[line] == HOLD_COPY) ||
                  ((hold_state[line] == HOLD_READ) && fill_return &&
                   (fill_return_line == HOLD_W'(line)));
      unique case (hold_state[line])
        HOLD_FREE:  busy_next = reserve_valid && line_first_free[line];
        HOLD_RESV:  busy_next = wr_needs_fill[hold_owner[line]];
        HOLD_MERGE: busy_next = 1'b0;
        default:    busy_next = 1'b1;
      endcase
      merge_pending_next |= data_next;
      hold_busy_next |= busy_next;
      hold_busy |= (hold_state[line] != HOLD_FREE);
    end
  end

endmodule

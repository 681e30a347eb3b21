// Live row sparing copy engine

module lmc_seq_copy
  import lmc_pkg::*;
(
  input logic                 clk,
  input logic                 rst_n,
  input lmc_spare_wr_t        regs_seq_spare_start,
  output logic                seq_regs_spare_done,
  input logic                 seq_copy_pause,
  output logic                copy_seq_quiet,
  output lmc_int_req_t        seq_map_copy_req,
  output logic                seq_map_copy_valid,
  input logic                 map_seq_copy_ready,
  output lmc_copy_window_t    seq_map_copy_window,
  output lmc_spare_wr_t       seq_map_spare_wr,
  input logic                 map_seq_copy_restart,
  input logic [LMC_COL_W-1:0] map_seq_restart_col,
  input lmc_rd_cpl_t          slot_all_cpl,
  input lmc_rd_fwd_t          queue_all_fwd
);

  localparam int unsigned SLOT_W      = $clog2(LMC_COPY_SLOTS);
  localparam int unsigned COLUMNS     = 1 << LMC_COL_W;
  localparam int unsigned RETRY_LIMIT = 3;

  // Life of one copy slot, which always holds a column with col[1:0] equal to its index
  typedef enum logic [2:0] {
    SLOT_FREE       = 3'd0,
    SLOT_READ_NEED  = 3'd1,
    SLOT_READ_SENT  = 3'd2,
    SLOT_WAIT       = 3'd3,
    SLOT_DATA       = 3'd4,
    SLOT_WRITE_SENT = 3'd5
  } lmc_copy_slot_e;

  logic                     active_q;
  lmc_spare_ent_t           entry_q;
  logic [LMC_SPARE_IDX_W-1:0] index_q;
  logic [LMC_COL_W:0]       read_col_q;
  logic [LMC_COL_W:0]       next_col_q;
  logic                     done_q;
  logic                     start;
  logic                     finish;

  lmc_copy_slot_e [LMC_COPY_SLOTS-1:0]         slot_state_q;
  lmc_copy_slot_e [LMC_COPY_SLOTS-1:0]         slot_state_d;
  logic [LMC_COPY_SLOTS-1:0][LMC_COL_W-1:0]    slot_col_q;
  logic [LMC_COPY_SLOTS-1:0]                   slot_stale_q;
  logic [LMC_COPY_SLOTS-1:0]                   slot_stale_d;
  logic [LMC_COPY_SLOTS-1:0]                   slot_redo_q;
  logic [LMC_COPY_SLOTS-1:0]                   slot_redo_d;
  logic [LMC_COPY_SLOTS-1:0][1:0]              slot_retry_q;
  logic [LMC_COPY_SLOTS-1:0][1:0]              slot_retry_d;
  logic [LMC_COPY_SLOTS-1:0]                   slot_capture;
  logic [LMC_COPY_SLOTS-1:0][LMC_LINE_BITS-1:0] slot_data_q;
  logic [LMC_COPY_SLOTS-1:0][LMC_WORDS-1:0]    slot_poison_q;

  logic [LMC_COPY_SLOTS-1:0] alloc;
  logic [LMC_COPY_SLOTS-1:0] restart_hit;
  logic [LMC_COPY_SLOTS-1:0] cpl_hit;
  logic [LMC_COPY_SLOTS-1:0] fwd_hit;
  logic [LMC_COPY_SLOTS-1:0] accept_read;
  logic [LMC_COPY_SLOTS-1:0] accept_write;
  logic [LMC_COPY_SLOTS-1:0] select_read;
  logic [LMC_COPY_SLOTS-1:0] select_write;
  logic [LMC_COPY_SLOTS-1:0] slot_done;

  logic              out_valid_q;
  logic              out_write_q;
  logic [SLOT_W-1:0] out_slot_q;
  logic              out_load;
  logic              out_valid_d;
  logic              out_write_d;
  logic [SLOT_W-1:0] out_slot_d;
  logic              accept;
  logic [SLOT_W-1:0] head_slot;

  logic [LMC_WORDS-1:0] cpl_poison;
  logic [LMC_WORDS-1:0] fwd_poison;
  logic                 cpl_retry;

  // Start and finish a copy
  assign start     = regs_seq_spare_start.valid && !active_q;
  assign head_slot = next_col_q[SLOT_W-1:0];
  assign accept    = out_valid_q && map_seq_copy_ready;
  assign finish    = active_q && slot_done[head_slot] && (next_col_q == (LMC_COL_W + 1)'(COLUMNS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
      end else if (finish) begin
        active_q <= 1'b0;
      end
      done_q <= finish;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      index_q <= '0;
    end else if (start) begin
      entry_q <= regs_seq_spare_start.entry;
      index_q <= regs_seq_spare_start.index;
    end
  end

  // Walk the columns in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_col_q <= '0;
    end else if (start) begin
      read_col_q <= '0;
    end else if (|alloc) begin
      read_col_q <= read_col_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_col_q <= '0;
    end else if (start) begin
      next_col_q <= '0;
    end else if (slot_done[head_slot]) begin
      next_col_q <= next_col_q + 1'b1;
    end
  end

  // Route returning lines to their slots
  always_comb begin
    for (int slot = 0; slot < LMC_COPY_SLOTS; slot++) begin
      cpl_hit[slot] = slot_all_cpl.valid && slot_all_cpl.tag.kind == LMC_RET_COPY
                      && slot_all_cpl.tag.index == LMC_TAG_IDX_W'(slot);
      fwd_hit[slot] = queue_all_fwd.valid && queue_all_fwd.tag.kind == LMC_RET_COPY
                      && queue_all_fwd.tag.index == LMC_TAG_IDX_W'(slot);
    end
  end

  // A PHY error is retried, then poisons the whole line
  assign cpl_retry      = slot_all_cpl.phy_error;
  assign cpl_poison     = slot_all_cpl.uncorrectable | {LMC_WORDS{slot_all_cpl.phy_error}};
  assign fwd_poison     = (queue_all_fwd.resp == LMC_RESP_SLVERR) ? queue_all_fwd.poison : '0;

  // Corrected words need nothing, the data is already corrected, and poisoned
  // words are already in the uncorrectable mask
  logic unused_corrected;
  assign unused_corrected = ^{slot_all_cpl.corrected, slot_all_cpl.poisoned};

  // Per-slot events
  always_comb begin
    for (int slot = 0; slot < LMC_COPY_SLOTS; slot++) begin
      alloc[slot] = active_q && slot_state_q[slot] == SLOT_FREE
                    && !read_col_q[LMC_COL_W] && read_col_q[SLOT_W-1:0] == SLOT_W'(slot);
      accept_read[slot]  = accept && !out_write_q && out_slot_q == SLOT_W'(slot);
      accept_write[slot] = accept && out_write_q && out_slot_q == SLOT_W'(slot);
      restart_hit[slot]  = active_q && map_seq_copy_restart
                           && map_seq_restart_col == slot_col_q[slot]
                           && (slot_state_q[slot] == SLOT_WAIT || slot_state_q[slot] == SLOT_DATA
                               || slot_state_q[slot] == SLOT_WRITE_SENT);
    end
  end

  // Pick the next request: the head column's write first, then the oldest read
  always_comb begin
    logic [SLOT_W-1:0] slot;
    slot         = '0;
    select_read  = '0;
    select_write = '0;
    out_load     = !out_valid_q || accept;
    if (out_load && slot_state_q[head_slot] == SLOT_DATA && !restart_hit[head_slot]) begin
      select_write[head_slot] = 1'b1;
    end else if (out_load && !seq_copy_pause) begin
      for (int step = LMC_COPY_SLOTS - 1; step >= 0; step--) begin
        slot = head_slot + SLOT_W'(step);
        if (slot_state_q[slot] == SLOT_READ_NEED) begin
          select_read       = '0;
          select_read[slot] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    out_valid_d = |select_read || |select_write;
    out_write_d = |select_write;
    out_slot_d  = '0;
    for (int slot = 0; slot < LMC_COPY_SLOTS; slot++) begin
      if (select_read[slot] || select_write[slot]) begin
        out_slot_d = SLOT_W'(slot);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_write_q <= 1'b0;
      out_slot_q  <= '0;
    end else if (out_load) begin
      out_valid_q <= out_valid_d;
      out_write_q <= out_write_d;
      out_slot_q  <= out_slot_d;
    end
  end

  // Slot state machines
  // A restart counts only for a column whose copy read was accepted in an
  // earlier cycle and whose copy write was not, because anything else is
  // already ordered after the host write that caused it.
  always_comb begin
    for (int slot = 0; slot < LMC_COPY_SLOTS; slot++) begin
      slot_state_d[slot] = slot_state_q[slot];
      slot_stale_d[slot] = slot_stale_q[slot];
      slot_redo_d[slot]  = slot_redo_q[slot];
      slot_retry_d[slot] = slot_retry_q[slot];
      slot_capture[slot] = 1'b0;
      slot_done[slot]    = 1'b0;
      unique case (slot_state_q[slot])
        SLOT_FREE: begin
          if (alloc[slot]) begin
            slot_state_d[slot] = SLOT_READ_NEED;
            slot_stale_d[slot] = 1'b0;
            slot_redo_d[slot]  = 1'b0;
            slot_retry_d[slot] = '0;
          end
        end
        SLOT_READ_NEED: begin
          if (select_read[slot]) begin
            slot_state_d[slot] = SLOT_READ_SENT;
          end
        end
        SLOT_READ_SENT: begin
          if (accept_read[slot]) begin
            slot_state_d[slot] = SLOT_WAIT;
          end
        end
        SLOT_WAIT: begin
          if (cpl_hit[slot] || fwd_hit[slot]) begin
            if (slot_stale_q[slot] || restart_hit[slot]) begin
              slot_state_d[slot] = SLOT_READ_NEED;
              slot_stale_d[slot] = 1'b0;
            end else if (cpl_hit[slot] && cpl_retry && slot_retry_q[slot] != 2'(RETRY_LIMIT)) begin
              slot_state_d[slot] = SLOT_READ_NEED;
              slot_retry_d[slot] = slot_retry_q[slot] + 1'b1;
            end else begin
              slot_state_d[slot] = SLOT_DATA;
              slot_capture[slot] = 1'b1;
            end
          end else if (restart_hit[slot]) begin
            slot_stale_d[slot] = 1'b1;
          end
        end
        SLOT_DATA: begin
          if (restart_hit[slot]) begin
            slot_state_d[slot] = SLOT_READ_NEED;
          end else if (select_write[slot]) begin
            slot_state_d[slot] = SLOT_WRITE_SENT;
          end
        end
        SLOT_WRITE_SENT: begin
          if (accept_write[slot]) begin
            if (slot_redo_q[slot] || restart_hit[slot]) begin
              slot_state_d[slot] = SLOT_READ_NEED;
              slot_redo_d[slot]  = 1'b0;
            end else begin
              slot_state_d[slot] = SLOT_FREE;
              slot_done[slot]    = 1'b1;
            end
          end else if (restart_hit[slot]) begin
            slot_redo_d[slot] = 1'b1;
          end
        end
        default: begin
          slot_state_d[slot] = SLOT_FREE;
        end
      endcase
    end
  end

  for (genvar slot = 0; slot < LMC_COPY_SLOTS; slot++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_state_q[slot] <= SLOT_FREE;
        slot_stale_q[slot] <= 1'b0;
        slot_redo_q[slot]  <= 1'b0;
        slot_retry_q[slot] <= '0;
        slot_col_q[slot]   <= '0;
      end else begin
        slot_state_q[slot] <= slot_state_d[slot];
        slot_stale_q[slot] <= slot_stale_d[slot];
        slot_redo_q[slot]  <= slot_redo_d[slot];
        slot_retry_q[slot] <= slot_retry_d[slot];
        if (alloc[slot]) begin
          slot_col_q[slot] <= read_col_q[LMC_COL_W-1:0];
        end
      end
    end

    // Line buffer, loaded only when a line is taken
    always_ff @(posedge clk) begin
      if (slot_capture[slot]) begin
        slot_data_q[slot]   <= cpl_hit[slot] ? slot_all_cpl.data : queue_all_fwd.data;
        slot_poison_q[slot] <= cpl_hit[slot] ? cpl_poison : fwd_poison;
      end
    end
  end

  // Build the request from the selected slot
  always_comb begin
    seq_map_copy_req                          = '0;
    seq_map_copy_req.kind                     = out_write_q ? LMC_REQ_COPY_WR : LMC_REQ_COPY_RD;
    seq_map_copy_req.use_dram_addr            = 1'b1;
    seq_map_copy_req.dram_addr.layer          = entry_q.layer;
    seq_map_copy_req.dram_addr.bank_group     = entry_q.bank[LMC_BANK_W-1:LMC_BA_W];
    seq_map_copy_req.dram_addr.bank           = entry_q.bank[LMC_BA_W-1:0];
    seq_map_copy_req.dram_addr.row            = out_write_q ? entry_q.spare_row : entry_q.row;
    seq_map_copy_req.dram_addr.col            = slot_col_q[out_slot_q];
    seq_map_copy_req.tag                      = LMC_TAG_IDX_W'(out_slot_q);
    if (out_write_q) begin
      seq_map_copy_req.strb   = '1;
      seq_map_copy_req.poison = slot_poison_q[out_slot_q];
      seq_map_copy_req.data   = slot_data_q[out_slot_q];
    end
  end

  assign seq_map_copy_valid = out_valid_q;

  // Copy window seen by the sparing stage
  always_comb begin
    seq_map_copy_window           = '0;
    seq_map_copy_window.active    = active_q;
    seq_map_copy_window.layer     = entry_q.layer;
    seq_map_copy_window.bank      = entry_q.bank;
    seq_map_copy_window.row       = entry_q.row;
    seq_map_copy_window.spare_row = entry_q.spare_row;
    seq_map_copy_window.next_col  = next_col_q[LMC_COL_W-1:0];
  end

  // Swap the table entry in the cycle the last copy write is accepted
  always_comb begin
    seq_map_spare_wr             = '0;
    seq_map_spare_wr.valid       = finish;
    seq_map_spare_wr.index       = index_q;
    seq_map_spare_wr.entry       = entry_q;
    seq_map_spare_wr.entry.valid = 1'b1;
  end

  assign seq_regs_spare_done = done_q;

  // No copy request in the pipeline or able to enter it
  // Lines held behind a paused head read cannot be written, so they do not
  // keep the engine busy.
  always_comb begin
    copy_seq_quiet = !out_valid_q && slot_state_q[head_slot] != SLOT_DATA;
    for (int slot = 0; slot < LMC_COPY_SLOTS; slot++) begin
      if (slot_state_q[slot] inside {SLOT_READ_SENT, SLOT_WAIT, SLOT_WRITE_SENT}) begin
        copy_seq_quiet = 1'b0;
      end
    end
  end

endmodule

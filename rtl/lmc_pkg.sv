// Loimaa-MC shared types

package lmc_pkg;

  // Maximum sizes
  localparam int unsigned LMC_LAYERS_MAX      = 8;
  localparam int unsigned LMC_BANKS_PER_LAYER = 16;
  localparam int unsigned LMC_BANK_GROUPS     = 4;
  localparam int unsigned LMC_RD_ENTRIES      = 64;
  localparam int unsigned LMC_WR_ENTRIES      = 64;
  localparam int unsigned LMC_SPARE_ENTRIES   = 32;
  localparam int unsigned LMC_AXI_ID_WIDTH    = 8;
  localparam int unsigned LMC_AXI_ADDR_WIDTH  = 40;
  localparam int unsigned LMC_AXI_DATA_WIDTH  = 512;
  localparam int unsigned LMC_AXI_STRB_WIDTH  = LMC_AXI_DATA_WIDTH / 8;

  // Line, word and beat geometry
  localparam int unsigned LMC_LINE_BYTES   = 64;
  localparam int unsigned LMC_LINE_BITS    = LMC_LINE_BYTES * 8;
  localparam int unsigned LMC_WORDS        = 8;
  localparam int unsigned LMC_WORD_BITS    = 64;
  localparam int unsigned LMC_CHECK_BITS   = 8;
  localparam int unsigned LMC_BEATS        = 4;
  localparam int unsigned LMC_BEAT_BITS    = 128;
  localparam int unsigned LMC_BEAT_CHECK   = 16;
  localparam int unsigned LMC_BEAT_WORDS   = 2;
  localparam int unsigned LMC_LANES        = 4;
  localparam int unsigned LMC_HOST_READS   = 64;

  // Field widths at the maximum size
  localparam int unsigned LMC_LAYER_W      = 3;
  localparam int unsigned LMC_BANK_W       = 4;
  localparam int unsigned LMC_BG_W         = 2;
  localparam int unsigned LMC_BA_W         = 2;
  localparam int unsigned LMC_BANK_IDX_W   = LMC_LAYER_W + LMC_BANK_W;
  localparam int unsigned LMC_BANKS_MAX    = LMC_LAYERS_MAX * LMC_BANKS_PER_LAYER;
  localparam int unsigned LMC_ROW_W        = 16;
  localparam int unsigned LMC_COL_W        = 6;
  localparam int unsigned LMC_BLOCK_W      = LMC_AXI_ADDR_WIDTH - 6;
  localparam int unsigned LMC_BLOCK_SEL_W  = 6;
  localparam int unsigned LMC_WR_IDX_W     = 6;
  localparam int unsigned LMC_TAG_IDX_W    = 6;
  localparam int unsigned LMC_SPARE_IDX_W  = 5;
  localparam int unsigned LMC_MR_ENTRIES   = 8;
  localparam int unsigned LMC_COPY_SLOTS   = 4;
  localparam int unsigned LMC_ERR_LOG_ENTRIES = 8;
  localparam int unsigned LMC_WAIT_W       = 12;

  // Initialization and training steps reported to the register block
  localparam logic [3:0] LMC_INIT_WAIT_START   = 4'd0;
  localparam logic [3:0] LMC_INIT_WAIT_PHY     = 4'd1;
  localparam logic [3:0] LMC_INIT_MODE_REGS    = 4'd2;
  localparam logic [3:0] LMC_INIT_TRAINING     = 4'd3;
  localparam logic [3:0] LMC_INIT_REFRESH      = 4'd4;
  localparam logic [3:0] LMC_INIT_DONE         = 4'd5;
  localparam logic [3:0] LMC_INIT_RETRAIN_PREP = 4'd6;
  localparam logic [3:0] LMC_INIT_RETRAINING   = 4'd7;

  // Map select value that yields a constant zero bit
  // The map reads every select past the block address as zero, so only
  // software and testbenches name this value.
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [LMC_BLOCK_SEL_W-1:0] LMC_MAP_SEL_ZERO = '1;
  /* verilator lint_on UNUSEDPARAM */

  // DRAM address of one 64-byte access
  typedef struct packed {
    logic [LMC_LAYER_W-1:0] layer;
    logic [LMC_BG_W-1:0]    bank_group;
    logic [LMC_BA_W-1:0]    bank;
    logic [LMC_ROW_W-1:0]   row;
    logic [LMC_COL_W-1:0]   col;
  } lmc_dram_addr_t;

  // Decoded row-slot commands
  typedef enum logic [3:0] {
    LMC_ROW_NOP   = 4'd0,
    LMC_ROW_ACT   = 4'd1,
    LMC_ROW_PRE   = 4'd2,
    LMC_ROW_PREA  = 4'd3,
    LMC_ROW_REFPB = 4'd4,
    LMC_ROW_REFAB = 4'd5,
    LMC_ROW_PDE   = 4'd6,
    LMC_ROW_PDX   = 4'd7,
    LMC_ROW_SRE   = 4'd8,
    LMC_ROW_SRX   = 4'd9,
    LMC_ROW_MRW   = 4'd10
  } lmc_row_op_e;

  // Row command: all_layers addresses every layer (merged rank, channel-wide commands)
  typedef struct packed {
    logic                   valid;
    lmc_row_op_e            op;
    logic                   all_layers;
    logic [LMC_LAYER_W-1:0] layer;
    logic [LMC_BANK_W-1:0]  bank;
    logic [LMC_ROW_W-1:0]   row;
    logic [7:0]             mr_addr;
    logic [7:0]             mr_data;
  } lmc_row_cmd_t;

  // Column command as seen by the PHY
  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic                   auto_pre;
    logic [LMC_LAYER_W-1:0] layer;
    logic                   layer_group;
    logic [LMC_BANK_W-1:0]  bank;
    logic [LMC_COL_W-1:0]   col;
  } lmc_col_cmd_t;

  // Source of a column command inside the controller
  typedef enum logic [1:0] {
    LMC_SRC_READ  = 2'd0,
    LMC_SRC_WRITE = 2'd1,
    LMC_SRC_FILL  = 2'd2
  } lmc_col_src_e;

  // Commands issued in one cycle, broadcast to every unit that tracks them
  typedef struct packed {
    lmc_row_cmd_t [1:0]      row;
    lmc_col_cmd_t            col;
    lmc_col_src_e            col_src;
    logic [LMC_WR_IDX_W-1:0] col_entry;
  } lmc_cmd_issue_t;

  // Return tag of a read, routing its completed line
  typedef enum logic [1:0] {
    LMC_RET_HOST  = 2'd0,
    LMC_RET_FILL  = 2'd1,
    LMC_RET_SCRUB = 2'd2,
    LMC_RET_COPY  = 2'd3
  } lmc_ret_kind_e;

  typedef struct packed {
    lmc_ret_kind_e            kind;
    logic [LMC_TAG_IDX_W-1:0] index;
  } lmc_ret_tag_t;

  // AXI response codes
  typedef enum logic [1:0] {
    LMC_RESP_OKAY   = 2'b00,
    LMC_RESP_EXOKAY = 2'b01,
    LMC_RESP_SLVERR = 2'b10,
    LMC_RESP_DECERR = 2'b11
  } lmc_resp_e;

  // Host read access after burst split
  typedef struct packed {
    logic [LMC_BLOCK_W-1:0]      block;
    logic [LMC_AXI_ID_WIDTH-1:0] id;
    logic                        qos_high;
    logic [LMC_TAG_IDX_W-1:0]    tag;
    logic [LMC_WAIT_W-1:0]       waited;
  } lmc_host_rd_t;

  // Host write access after burst split
  typedef struct packed {
    logic [LMC_BLOCK_W-1:0]        block;
    logic                          qos_high;
    logic [LMC_AXI_STRB_WIDTH-1:0] strb;
    logic [LMC_LINE_BITS-1:0]      data;
    logic [LMC_WAIT_W-1:0]         waited;
  } lmc_host_wr_t;

  // Internal request sources entering the request pipeline
  typedef enum logic [2:0] {
    LMC_REQ_HOST_RD  = 3'd0,
    LMC_REQ_HOST_WR  = 3'd1,
    LMC_REQ_SCRUB_RD = 3'd2,
    LMC_REQ_SCRUB_WB = 3'd3,
    LMC_REQ_COPY_RD  = 3'd4,
    LMC_REQ_COPY_WR  = 3'd5
  } lmc_req_kind_e;

  // Internal read or write entering the request pipeline (scrub, copy)
  typedef struct packed {
    lmc_req_kind_e                 kind;
    logic [LMC_BLOCK_W-1:0]        block;
    logic                          use_dram_addr;
    lmc_dram_addr_t                dram_addr;
    logic [LMC_TAG_IDX_W-1:0]      tag;
    logic [LMC_AXI_STRB_WIDTH-1:0] strb;
    logic [LMC_WORDS-1:0]          poison;
    logic [LMC_LINE_BITS-1:0]      data;
  } lmc_int_req_t;

  // Request leaving the request pipeline into the command queues
  typedef struct packed {
    lmc_req_kind_e                 kind;
    logic [LMC_BLOCK_W-1:0]        block;
    lmc_dram_addr_t                addr;
    logic                          mirror;
    logic [LMC_ROW_W-1:0]          mirror_row;
    logic                          qos_high;
    lmc_ret_tag_t                  tag;
    logic [LMC_AXI_STRB_WIDTH-1:0] strb;
    logic [LMC_WORDS-1:0]          poison;
    logic [LMC_LINE_BITS-1:0]      data;
    logic [LMC_WAIT_W-1:0]         waited;
  } lmc_req_t;

  // Per-entry view that the queues give the scheduler
  typedef enum logic [1:0] {
    LMC_ROWST_CLOSED   = 2'd0,
    LMC_ROWST_HIT      = 2'd1,
    LMC_ROWST_CONFLICT = 2'd2
  } lmc_row_state_e;

  typedef struct packed {
    logic                      valid;
    logic                      fill;
    logic [LMC_BANK_IDX_W-1:0] bank;
    logic [LMC_ROW_W-1:0]      row;
    logic [LMC_COL_W-1:0]      col;
    lmc_row_state_e            row_state;
    logic                      qos_high;
    logic                      past_cap;
  } lmc_sched_ent_t;

  // Scheduler pick, given to the queues in the cycle it is made
  typedef struct packed {
    logic                    valid;
    logic                    fast;
    lmc_col_src_e            src;
    logic [LMC_WR_IDX_W-1:0] entry;
  } lmc_pick_t;

  // Line handed to the slot engine the cycle after its write command
  typedef struct packed {
    logic                     valid;
    logic [LMC_WORDS-1:0]     word_mask;
    logic [LMC_WORDS-1:0]     poison;
    logic [LMC_LINE_BITS-1:0] data;
  } lmc_wr_line_t;

  // Completed read line, routed by tag
  typedef struct packed {
    logic                     valid;
    lmc_ret_tag_t             tag;
    logic [LMC_WORDS-1:0]     corrected;
    logic [LMC_WORDS-1:0]     uncorrectable;
    logic [LMC_WORDS-1:0]     poisoned;
    logic                     phy_error;
    logic [LMC_LINE_BITS-1:0] data;
  } lmc_rd_cpl_t;

  // Decode flags of one read beat, before the line is assembled
  typedef struct packed {
    logic                      missing;
    logic [LMC_BEAT_WORDS-1:0] corrected;
    logic [LMC_BEAT_WORDS-1:0] uncorrectable;
    logic [LMC_BEAT_WORDS-1:0] poisoned;
  } lmc_beat_flags_t;

  // Read answered from the write queue or with an error
  typedef struct packed {
    logic                     valid;
    lmc_ret_tag_t             tag;
    lmc_resp_e                resp;
    logic [LMC_WORDS-1:0]     poison;
    logic [LMC_LINE_BITS-1:0] data;
  } lmc_rd_fwd_t;

  // Error event for the log and counters
  typedef enum logic [2:0] {
    LMC_ERR_NONE     = 3'd0,
    LMC_ERR_CE       = 3'd1,
    LMC_ERR_UE       = 3'd2,
    LMC_ERR_PHY      = 3'd3,
    LMC_ERR_POISON   = 3'd4,
    LMC_ERR_SCRUB_CE = 3'd5,
    LMC_ERR_SCRUB_UE = 3'd6
  } lmc_err_kind_e;

  typedef struct packed {
    logic                   valid;
    lmc_err_kind_e          kind;
    lmc_dram_addr_t         addr;
    logic [LMC_WORDS-1:0]   words;
  } lmc_err_event_t;

  // One DRAM timing set, in controller cycles unless noted
  typedef struct packed {
    logic       half_rate;
    logic [7:0] t_rcd;
    logic [7:0] t_rp;
    logic [7:0] t_ras;
    logic [7:0] t_rc;
    logic [7:0] t_rrd_s;
    logic [7:0] t_rrd_l;
    logic [7:0] t_ccd_s;
    logic [7:0] t_ccd_l;
    logic [7:0] t_faw;
    logic [7:0] t_rtp;
    logic [7:0] t_wr;
    logic [7:0] t_wtr_s;
    logic [7:0] t_wtr_l;
    logic [15:0] t_refi;
    logic [9:0] t_rfcpb;
    logic [9:0] t_rfcab;
    logic [7:0] t_xp;
    logic [7:0] t_cke;
    logic [9:0] t_xs;
    logic [9:0] t_ckesr;
    logic [7:0] t_mrd;
    logic [5:0] rl;
    logic [5:0] wl;
    logic [3:0] gap_rw;
    logic [3:0] gap_wr;
  } lmc_timing_t;

  // Mode-register write of the init and switch tables
  typedef struct packed {
    logic       enable;
    logic [7:0] addr;
    logic [7:0] data;
  } lmc_mrw_t;

  // Per-bit select address map
  typedef struct packed {
    logic [LMC_BLOCK_SEL_W-1:0]                 capacity_log2;
    logic [LMC_LAYER_W-1:0][LMC_BLOCK_SEL_W-1:0] layer_sel;
    logic [LMC_BG_W-1:0][LMC_BLOCK_SEL_W-1:0]    bank_group_sel;
    logic [LMC_BA_W-1:0][LMC_BLOCK_SEL_W-1:0]    bank_sel;
    logic [LMC_ROW_W-1:0][LMC_BLOCK_SEL_W-1:0]   row_sel;
    logic [LMC_COL_W-1:0][LMC_BLOCK_SEL_W-1:0]   col_sel;
  } lmc_map_cfg_t;

  // Scheduler and page policy
  typedef struct packed {
    logic        in_order;
    logic [6:0]  wr_high_mark;
    logic [6:0]  wr_low_mark;
    logic [11:0] age_cap;
    logic [5:0]  hit_limit;
    logic [3:0]  switch_after;
    logic [3:0]  qos_threshold;
    logic [7:0]  page_idle;
  } lmc_sched_cfg_t;

  // Refresh and power states
  typedef struct packed {
    logic        refresh_enable;
    logic        all_bank;
    logic        pd_enable;
    logic [9:0]  pd_idle;
    logic        sr_enable;
    logic [15:0] sr_idle;
    logic        sr_request;
  } lmc_power_cfg_t;

  // Patrol scrub
  typedef struct packed {
    logic        enable;
    logic [19:0] interval;
  } lmc_scrub_cfg_t;

  // Boot configuration, locked once initialization starts
  typedef struct packed {
    logic [1:0] layers_log2;
    logic       merged;
  } lmc_boot_cfg_t;

  // Active configuration seen by the units
  typedef struct packed {
    lmc_boot_cfg_t                           boot;
    lmc_map_cfg_t                            map;
    lmc_sched_cfg_t                          sched;
    lmc_power_cfg_t                          power;
    lmc_scrub_cfg_t                          scrub;
    logic                                    timing_sel;
    lmc_timing_t [1:0]                       timing;
    lmc_mrw_t [1:0][LMC_MR_ENTRIES-1:0]      mrw;
  } lmc_cfg_t;

  // Row-sparing table entry
  typedef struct packed {
    logic                   valid;
    logic [LMC_LAYER_W-1:0] layer;
    logic [LMC_BANK_W-1:0]  bank;
    logic [LMC_ROW_W-1:0]   row;
    logic [LMC_ROW_W-1:0]   spare_row;
  } lmc_spare_ent_t;

  typedef struct packed {
    logic                       valid;
    logic [LMC_SPARE_IDX_W-1:0] index;
    lmc_spare_ent_t             entry;
  } lmc_spare_wr_t;

  // Live-sparing copy window
  typedef struct packed {
    logic                   active;
    logic [LMC_LAYER_W-1:0] layer;
    logic [LMC_BANK_W-1:0]  bank;
    logic [LMC_ROW_W-1:0]   row;
    logic [LMC_ROW_W-1:0]   spare_row;
    logic [LMC_COL_W-1:0]   next_col;
  } lmc_copy_window_t;

  // Refresh request of one layer (the whole rank when merged). A forced request
  // serves its snapshot first only with serve set, and hold_next also holds the
  // bank after the pointer.
  typedef struct packed {
    logic                  valid;
    logic                  forced;
    logic                  serve;
    logic                  hold_next;
    logic [LMC_BANK_W-1:0] bank;
  } lmc_ref_req_t;

  // One lane of the PHY data interface
  typedef struct packed {
    logic                         valid;
    logic [LMC_BEAT_WORDS-1:0]    mask;
    logic [LMC_BEAT_CHECK-1:0]    check;
    logic [LMC_BEAT_BITS-1:0]     data;
  } lmc_beat_t;

  // Pending commit as seen by the sequencer
  typedef struct packed {
    logic valid;
    logic map_change;
    logic switch_set;
    logic new_set;
  } lmc_commit_req_t;

  // Check-bit column of one SECDED (72,64) data bit
  //
  // Hsiao code: data bit i takes the i-th 8-bit column in a list of every
  // weight-3 column in increasing value, then the first eight weight-5 columns
  // in increasing value. Check bit j covers the data bits whose column has
  // bit j set, and its own column is the unit vector.
  function automatic logic [LMC_CHECK_BITS-1:0] lmc_ecc_column(input int unsigned data_bit);
    int unsigned found;
    logic [LMC_CHECK_BITS-1:0] column;
    found  = 0;
    column = '0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned value = 0; value < 256; value++) begin
        if ($countones(value[7:0]) == weight) begin
          if (found == data_bit) begin
            column = value[7:0];
          end
          found++;
        end
      end
    end
    return column;
  endfunction

  // Check bits inverted to mark a poisoned codeword
  localparam logic [LMC_CHECK_BITS-1:0] LMC_ECC_POISON = 8'b0000_0011;

  // Bank number inside the 128-bank space
  function automatic logic [LMC_BANK_IDX_W-1:0] lmc_bank_index(
      input logic [LMC_LAYER_W-1:0] layer,
      input logic [LMC_BANK_W-1:0]  bank
  );
    return {layer, bank};
  endfunction

  // Bank after a refresh pointer, in the order of the pointer
  function automatic logic [LMC_BANK_W-1:0] lmc_ref_next_bank(input logic [LMC_BANK_W-1:0] bank);
    return (bank == LMC_BANK_W'(LMC_BANKS_PER_LAYER - 1)) ? '0 : bank + LMC_BANK_W'(1);
  endfunction

  // Request kinds that take a read-queue entry or a read command
  function automatic logic lmc_req_is_read(input lmc_req_kind_e kind);
    return (kind == LMC_REQ_HOST_RD) || (kind == LMC_REQ_SCRUB_RD) || (kind == LMC_REQ_COPY_RD);
  endfunction

  // Layers in use at boot, with the merged rank as layer 0
  function automatic logic [LMC_LAYERS_MAX-1:0] lmc_layer_active(input lmc_boot_cfg_t boot);
    logic [LMC_LAYERS_MAX-1:0] active;
    for (int l = 0; l < LMC_LAYERS_MAX; l++) begin
      active[l] = boot.merged ? (l == 0) : (l < (1 << boot.layers_log2));
    end
    return active;
  endfunction

  // Vectors searched for their lowest set bit, widened to this size
  localparam int unsigned LMC_SEARCH_W     = 128;
  localparam int unsigned LMC_SEARCH_IDX_W = $clog2(LMC_SEARCH_W);

  // Keep only the lowest set bit
  function automatic logic [LMC_SEARCH_W-1:0] lmc_lowest_one(input logic [LMC_SEARCH_W-1:0] bits);
    return bits & ~(bits - LMC_SEARCH_W'(1));
  endfunction

  // Index of a one-hot vector by AND-OR, zero when empty
  function automatic logic [LMC_SEARCH_IDX_W-1:0] lmc_onehot_index(input logic [LMC_SEARCH_W-1:0] onehot);
    logic [LMC_SEARCH_IDX_W-1:0] index;
    index = '0;
    for (int i = 0; i < LMC_SEARCH_W; i++) begin
      index |= onehot[i] ? LMC_SEARCH_IDX_W'(i) : '0;
    end
    return index;
  endfunction

  // Advance a wait count by one cycle, saturating at all ones
  function automatic logic [LMC_WAIT_W-1:0] lmc_wait_step(input logic [LMC_WAIT_W-1:0] waited);
    return (&waited) ? waited : waited + LMC_WAIT_W'(1);
  endfunction

endpackage

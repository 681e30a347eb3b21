// Write data buffer

module lmc_queue_data_buffer
  import lmc_pkg::*;
#(
    parameter  int unsigned WR_ENTRIES = LMC_WR_ENTRIES,
    localparam int unsigned WR_IDX_W   = (WR_ENTRIES > 1) ? $clog2(WR_ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // New data from the enqueue stage, written one cycle later
    input logic                          enq_write_valid,
    input logic [          WR_IDX_W-1:0] enq_write_line,
    input logic [         LMC_WORDS-1:0] enq_write_words,
    input logic [         LMC_WORDS-1:0] enq_write_rmw,
    input logic [LMC_AXI_STRB_WIDTH-1:0] enq_write_strb,
    input logic [     LMC_LINE_BITS-1:0] enq_write_data,

    // Fill merge, written one cycle later with the holding line data
    input logic                          fill_write_valid,
    input logic [          WR_IDX_W-1:0] fill_write_line,
    input logic [         LMC_WORDS-1:0] fill_write_words,
    input logic [LMC_AXI_STRB_WIDTH-1:0] fill_write_keep,
    input logic [     LMC_LINE_BITS-1:0] fill_data_m1,

    // Shared read port of copy B
    input  logic                     portb_read_valid,
    input  logic [     WR_IDX_W-1:0] portb_read_line,
    output logic [LMC_LINE_BITS-1:0] portb_data_m1,

    // Write issue read port of copy A
    input  logic                     issue_read_valid,
    input  logic [     WR_IDX_W-1:0] issue_read_line,
    output logic [LMC_LINE_BITS-1:0] issue_data_m1,

    // Write port activity, for the checker
    output logic enq_write_m1,
    output logic fill_write_m1
);

  localparam int unsigned BYTES_PER_WORD = LMC_AXI_STRB_WIDTH / LMC_WORDS;
  localparam int unsigned COPIES = 2;

  // Round the RAMs up to the macro depth, because the PDK has no shallower
  // two-port register file for the reduced layout size
  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned RAM_DEPTH = (WR_ENTRIES < MACRO_DEPTH) ? MACRO_DEPTH : WR_ENTRIES;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  logic [          WR_IDX_W-1:0]                    enq_line_m1;
  logic [         LMC_WORDS-1:0]                    enq_words_m1;
  logic [         LMC_WORDS-1:0]                    enq_rmw_m1;
  logic [LMC_AXI_STRB_WIDTH-1:0]                    enq_strb_m1;
  logic [     LMC_LINE_BITS-1:0]                    enq_data_m1;
  logic [          WR_IDX_W-1:0]                    fill_line_m1;
  logic [         LMC_WORDS-1:0]                    fill_words_m1;
  logic [LMC_AXI_STRB_WIDTH-1:0]                    fill_keep_m1;

  logic                                             ram_write_valid;
  logic [          WR_IDX_W-1:0]                    ram_write_line;
  logic [         LMC_WORDS-1:0]                    ram_write_words;
  logic [     LMC_LINE_BITS-1:0]                    ram_write_data;

  logic                                             bypass_valid_q;
  logic [          WR_IDX_W-1:0]                    bypass_line_q;
  logic [         LMC_WORDS-1:0]                    bypass_words_q;
  logic [     LMC_LINE_BITS-1:0]                    bypass_data_q;
  logic [          WR_IDX_W-1:0]                    portb_line_q;
  logic [          WR_IDX_W-1:0]                    issue_line_q;

  logic [            COPIES-1:0][LMC_LINE_BITS-1:0] ram_read_data;
  logic [     LMC_LINE_BITS-1:0]                    portb_raw;
  logic [     LMC_LINE_BITS-1:0]                    issue_raw;

  // Enqueue and fill write stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_write_m1  <= 1'b0;
      fill_write_m1 <= 1'b0;
    end else begin
      enq_write_m1  <= enq_write_valid;
      fill_write_m1 <= fill_write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_write_valid) begin
      enq_line_m1  <= enq_write_line;
      enq_words_m1 <= enq_write_words;
      enq_rmw_m1   <= enq_write_rmw;
      enq_strb_m1  <= enq_write_strb;
      enq_data_m1  <= enq_write_data;
    end
    if (fill_write_valid) begin
      fill_line_m1  <= fill_write_line;
      fill_words_m1 <= fill_write_words;
      fill_keep_m1  <= fill_write_keep;
    end
  end

  // Merge bytes with the stored line read one cycle earlier
  always_comb begin
    ram_write_valid = enq_write_m1 || fill_write_m1;
    ram_write_line  = enq_write_m1 ? enq_line_m1 : fill_line_m1;
    ram_write_words = enq_write_m1 ? enq_words_m1 : fill_words_m1;
    for (int byte_index = 0; byte_index < LMC_AXI_STRB_WIDTH; byte_index++) begin
      logic [7:0] stored;
      logic [7:0] merged;
      stored = portb_data_m1[byte_index*8+:8];
      if (enq_write_m1) begin
        if (enq_rmw_m1[byte_index/BYTES_PER_WORD] && !enq_strb_m1[byte_index]) begin
          merged = stored;
        end else begin
          merged = enq_data_m1[byte_index*8+:8];
        end
      end else begin
        merged = fill_keep_m1[byte_index] ? stored : fill_data_m1[byte_index*8+:8];
      end
      ram_write_data[byte_index*8+:8] = merged;
    end
  end

  // Two copies, eight word-wide RAMs each, written together
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    for (genvar word = 0; word < LMC_WORDS; word++) begin : g_word
      lmc_ram_1r1w #(
          .WIDTH(LMC_WORD_BITS),
          .DEPTH(RAM_DEPTH)
      ) u_ram (
          .clk         (clk),
          .write_enable(ram_write_valid && ram_write_words[word]),
          .write_addr  (RAM_ADDR_W'(ram_write_line)),
          .write_data  (ram_write_data[word*LMC_WORD_BITS+:LMC_WORD_BITS]),
          .read_enable ((copy == 0) ? issue_read_valid : portb_read_valid),
          .read_addr   (RAM_ADDR_W'((copy == 0) ? issue_read_line : portb_read_line)),
          .read_data   (ram_read_data[copy][word*LMC_WORD_BITS+:LMC_WORD_BITS])
      );
    end
  end

  assign issue_raw = ram_read_data[0];
  assign portb_raw = ram_read_data[1];

  // Remember the write of this cycle, because a read of the same line in
  // the same cycle returns the old words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_valid_q <= 1'b0;
    end else begin
      bypass_valid_q <= ram_write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_write_valid) begin
      bypass_line_q  <= ram_write_line;
      bypass_words_q <= ram_write_words;
      bypass_data_q  <= ram_write_data;
    end
    if (portb_read_valid) begin
      portb_line_q <= portb_read_line;
    end
    if (issue_read_valid) begin
      issue_line_q <= issue_read_line;
    end
  end

  // Correct both read ports with the bypassed write
  always_comb begin
    for (int word = 0; word < LMC_WORDS; word++) begin
      logic portb_hit;
      logic issue_hit;
      portb_hit = bypass_valid_q && bypass_words_q[word] && (bypass_line_q == portb_line_q);
      issue_hit = bypass_valid_q && bypass_words_q[word] && (bypass_line_q == issue_line_q);
      portb_data_m1[word*LMC_WORD_BITS+:LMC_WORD_BITS] =
          portb_hit ? bypass_data_q[word*LMC_WORD_BITS+:LMC_WORD_BITS]
                    : portb_raw[word*LMC_WORD_BITS+:LMC_WORD_BITS];
      issue_data_m1[word*LMC_WORD_BITS+:LMC_WORD_BITS] =
          issue_hit ? bypass_data_q[word*LMC_WORD_BITS+:LMC_WORD_BITS]
                    : issue_raw[word*LMC_WORD_BITS+:LMC_WORD_BITS];
    end
  end

endmodule

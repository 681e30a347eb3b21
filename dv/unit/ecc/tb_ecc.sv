// ECC unit testbench

module tb_ecc;
  import lmc_pkg::*;

  localparam longint unsigned SEED = 64'h5EC0_DED7_2640_0001;
  localparam int unsigned RANDOM_WORDS = 4000;
  localparam int unsigned FLIP_WORDS = 400;
  localparam int unsigned DOUBLE_TRIALS = 20000;
  localparam int unsigned EXHAUSTIVE_WORDS = 4;

  // Check-bit masks as published in the ECC table of the specification
  localparam logic [7:0][63:0] PUBLISHED_MASKS = {
    64'h00FFFFF800000000, 64'hC0FC0007FFF00000, 64'h3E83E007C00FFC00, 64'hBD421E043C0F03F0,
    64'h7B2111C22388E38E, 64'hF710893112649A6D, 64'hEF0844A88952555B, 64'hDF04225844B12CB7
  };

  logic [63:0] enc_data;
  logic        enc_poison;
  logic [7:0]  enc_check;
  logic [63:0] dec_data;
  logic [7:0]  dec_check;
  logic [63:0] dec_data_corrected;
  logic        dec_corrected;
  logic        dec_uncorrectable;
  logic        dec_poisoned;

  lmc_ecc_enc u_enc (
    .data   (enc_data),
    .poison (enc_poison),
    .check  (enc_check)
  );

  lmc_ecc_dec u_dec (
    .data           (dec_data),
    .check          (dec_check),
    .data_corrected (dec_data_corrected),
    .corrected      (dec_corrected),
    .uncorrectable  (dec_uncorrectable),
    .poisoned       (dec_poisoned)
  );

  longint unsigned rng_state = SEED;
  int unsigned     errors = 0;
  int unsigned     checks = 0;
  logic [7:0]      reference_columns [64];

  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned ones(input logic [7:0] value);
    int unsigned count = 0;
    for (int unsigned position = 0; position < 8; position++) begin
      count += int'(value[position]);
    end
    return count;
  endfunction

  // Build the Hsiao columns: weight 3 ascending, then the first weight-5 values
  task automatic build_reference();
    int unsigned filled = 0;
    for (int unsigned value = 0; value < 256 && filled < 64; value++) begin
      if (ones(8'(value)) == 3) begin
        reference_columns[filled] = 8'(value);
        filled++;
      end
    end
    for (int unsigned value = 0; value < 256 && filled < 64; value++) begin
      if (ones(8'(value)) == 5) begin
        reference_columns[filled] = 8'(value);
        filled++;
      end
    end
  endtask

  function automatic logic [7:0] reference_check(input logic [63:0] data);
    logic [7:0] check = '0;
    for (int unsigned position = 0; position < 64; position++) begin
      if (data[position]) begin
        check ^= reference_columns[position];
      end
    end
    return check;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("  error: %s", what);
    end
  endtask

  // Encode one word and compare with the reference
  task automatic check_encode(input logic [63:0] data);
    logic [7:0] expected;
    expected   = reference_check(data);
    enc_data   = data;
    enc_poison = 1'b0;
    #1;
    checks++;
    if (enc_check !== expected) begin
      fail($sformatf("encode %h gave %h, expected %h", data, enc_check, expected));
    end
    enc_poison = 1'b1;
    #1;
    checks++;
    if (enc_check !== (expected ^ LMC_ECC_POISON)) begin
      fail($sformatf("poisoned encode %h gave %h", data, enc_check));
    end
  endtask

  // Decode a codeword and compare with what the flips predict
  task automatic check_decode(input logic [63:0] data, input logic [71:0] flips, input string what);
    logic [71:0] codeword;
    logic [7:0]  syndrome;
    int unsigned flipped;
    logic        expect_corrected;
    logic        expect_uncorrectable;
    codeword  = {reference_check(data), data} ^ flips;
    dec_data  = codeword[63:0];
    dec_check = codeword[71:64];
    syndrome  = dec_check ^ reference_check(dec_data);
    flipped   = 0;
    for (int unsigned position = 0; position < 72; position++) begin
      flipped += int'(flips[position]);
    end
    expect_corrected     = (flipped == 1);
    expect_uncorrectable = (flipped == 2);
    #1;
    checks++;
    if (dec_corrected !== expect_corrected || dec_uncorrectable !== expect_uncorrectable) begin
      fail($sformatf("%s: data %h flips %h gave corrected %b uncorrectable %b", what, data, flips,
                     dec_corrected, dec_uncorrectable));
    end
    if (flipped <= 1 && dec_data_corrected !== data) begin
      fail($sformatf("%s: data %h flips %h returned %h", what, data, flips, dec_data_corrected));
    end
    if (dec_poisoned !== (syndrome == 8'h03)) begin
      fail($sformatf("%s: poison flag %b for syndrome %h", what, dec_poisoned, syndrome));
    end
  endtask

  logic [63:0] words [$];

  initial begin
    fork
      begin
        #10_000_000;
        $display("TEST FAILED: watchdog expired");
        $fatal(1, "watchdog");
      end
    join_none

    build_reference();

    // Compare the reference with the published masks
    $display("[tb_ecc] comparing the reference columns with the published masks");
    for (int unsigned check_bit = 0; check_bit < 8; check_bit++) begin
      automatic logic [63:0] mask = '0;
      for (int unsigned position = 0; position < 64; position++) begin
        mask[position] = reference_columns[position][check_bit];
      end
      checks++;
      if (mask !== PUBLISHED_MASKS[check_bit]) begin
        fail($sformatf("check bit %0d mask %h differs from the published %h", check_bit, mask,
                       PUBLISHED_MASKS[check_bit]));
      end
    end

    // Pick directed and random words
    words.push_back('0);
    words.push_back('1);
    for (int unsigned position = 0; position < 64; position++) begin
      words.push_back(64'd1 << position);
      words.push_back(~(64'd1 << position));
    end
    while (words.size() < RANDOM_WORDS) begin
      words.push_back(next_random());
    end

    $display("[tb_ecc] encoding %0d words, plain and poisoned", words.size());
    foreach (words[index]) begin
      check_encode(words[index]);
    end

    $display("[tb_ecc] clean decode and every single-bit error of %0d words", FLIP_WORDS);
    for (int unsigned index = 0; index < FLIP_WORDS; index++) begin
      check_decode(words[index], '0, "clean");
      for (int unsigned position = 0; position < 72; position++) begin
        check_decode(words[index], 72'd1 << position, "single");
      end
    end

    $display("[tb_ecc] %0d random double-bit errors", DOUBLE_TRIALS);
    for (int unsigned trial = 0; trial < DOUBLE_TRIALS; trial++) begin
      int unsigned first;
      int unsigned second;
      first  = int'(next_random() % 72);
      second = int'(next_random() % 71);
      if (second >= first) begin
        second++;
      end
      check_decode(next_random(), (72'd1 << first) | (72'd1 << second), "double");
    end

    $display("[tb_ecc] every double-bit error of %0d words", EXHAUSTIVE_WORDS);
    for (int unsigned index = 0; index < EXHAUSTIVE_WORDS; index++) begin
      for (int unsigned first = 0; first < 72; first++) begin
        for (int unsigned second = first + 1; second < 72; second++) begin
          check_decode(words[words.size() - 1 - index], (72'd1 << first) | (72'd1 << second),
                       "double");
        end
      end
    end

    $display("[tb_ecc] poisoned words");
    foreach (words[index]) begin
      dec_data  = words[index];
      dec_check = reference_check(words[index]) ^ LMC_ECC_POISON;
      #1;
      checks++;
      if (!dec_uncorrectable || dec_corrected || !dec_poisoned) begin
        fail($sformatf("poisoned word %h decoded corrected %b uncorrectable %b poisoned %b",
                       words[index], dec_corrected, dec_uncorrectable, dec_poisoned));
      end
    end

    $display("[tb_ecc] %0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $display("TEST FAILED: %0d ECC mismatches", errors);
      $fatal(1, "ECC mismatches");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

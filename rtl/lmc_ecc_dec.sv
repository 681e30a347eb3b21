// SECDED (72,64) decoder

module lmc_ecc_dec
  import lmc_pkg::*;
(
  input  logic [LMC_WORD_BITS-1:0]  data,
  input  logic [LMC_CHECK_BITS-1:0] check,
  output logic [LMC_WORD_BITS-1:0]  data_corrected,
  output logic                      corrected,
  output logic                      uncorrectable,
  output logic                      poisoned
);

  // Data-bit columns of the H matrix
  function automatic logic [LMC_WORD_BITS-1:0][LMC_CHECK_BITS-1:0] data_columns();
    logic [LMC_WORD_BITS-1:0][LMC_CHECK_BITS-1:0] columns;
    for (int unsigned bit_index = 0; bit_index < LMC_WORD_BITS; bit_index++) begin
      columns[bit_index] = lmc_ecc_column(bit_index);
    end
    return columns;
  endfunction

  localparam logic [LMC_WORD_BITS-1:0][LMC_CHECK_BITS-1:0] DATA_COLUMNS = data_columns();

  localparam int unsigned SYNDROMES = 2 ** LMC_CHECK_BITS;

  // Syndromes of a single flipped bit, in a data or a check bit
  function automatic logic [SYNDROMES-1:0] single_syndromes();
    logic [SYNDROMES-1:0] single;
    single = '0;
    for (int unsigned bit_index = 0; bit_index < LMC_WORD_BITS; bit_index++) begin
      single[lmc_ecc_column(bit_index)] = 1'b1;
    end
    for (int unsigned check_index = 0; check_index < LMC_CHECK_BITS; check_index++) begin
      single[1 << check_index] = 1'b1;
    end
    return single;
  endfunction

  localparam logic [SYNDROMES-1:0] SINGLE_SYNDROMES = single_syndromes();

  logic [LMC_CHECK_BITS-1:0] check_expected;
  logic [LMC_CHECK_BITS-1:0] syndrome;
  logic [LMC_WORD_BITS-1:0]  flip;

  // Recompute the check bits
  lmc_ecc_enc u_recompute (
    .data   (data),
    .poison (1'b0),
    .check  (check_expected)
  );

  assign syndrome = check ^ check_expected;

  // Match the syndrome against every data column
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < LMC_WORD_BITS; bit_index++) begin
      flip[bit_index] = (syndrome == DATA_COLUMNS[bit_index]);
    end
  end

  // Classify the word
  // The flags index a constant table by the syndrome instead of ORing the 64
  // column matches, which keeps them off the end of the read return path.
  assign data_corrected = data ^ flip;
  assign corrected      = SINGLE_SYNDROMES[syndrome];
  assign uncorrectable  = (syndrome != '0) && !SINGLE_SYNDROMES[syndrome];
  assign poisoned       = (syndrome == LMC_ECC_POISON);

endmodule

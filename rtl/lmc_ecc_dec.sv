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

  logic [LMC_CHECK_BITS-1:0] check_expected;
  logic [LMC_CHECK_BITS-1:0] syndrome;
  logic [LMC_WORD_BITS-1:0]  flip;
  logic                      check_bit_error;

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
  assign check_bit_error = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);
  assign data_corrected  = data ^ flip;
  assign corrected       = (|flip) || check_bit_error;
  assign uncorrectable   = (syndrome != '0) && !corrected;
  assign poisoned        = (syndrome == LMC_ECC_POISON);

endmodule

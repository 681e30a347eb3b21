// SECDED (72,64) encoder

module lmc_ecc_enc
  import lmc_pkg::*;
(
  input  logic [LMC_WORD_BITS-1:0]  data,
  input  logic                      poison,
  output logic [LMC_CHECK_BITS-1:0] check
);

  // Gather the data bits of each check bit
  function automatic logic [LMC_CHECK_BITS-1:0][LMC_WORD_BITS-1:0] check_masks();
    logic [LMC_CHECK_BITS-1:0][LMC_WORD_BITS-1:0] masks;
    logic [LMC_CHECK_BITS-1:0]                    column;
    masks = '0;
    for (int unsigned bit_index = 0; bit_index < LMC_WORD_BITS; bit_index++) begin
      column = lmc_ecc_column(bit_index);
      for (int unsigned check_index = 0; check_index < LMC_CHECK_BITS; check_index++) begin
        masks[check_index][bit_index] = column[check_index];
      end
    end
    return masks;
  endfunction

  localparam logic [LMC_CHECK_BITS-1:0][LMC_WORD_BITS-1:0] CHECK_MASKS = check_masks();

  logic [LMC_CHECK_BITS-1:0] parity;

  // Compute even parity per check bit
  always_comb begin
    for (int unsigned check_index = 0; check_index < LMC_CHECK_BITS; check_index++) begin
      parity[check_index] = ^(data & CHECK_MASKS[check_index]);
    end
  end

  // Invert the poison bits on request
  assign check = poison ? (parity ^ LMC_ECC_POISON) : parity;

endmodule

// =============================================================================
// rp_ecc_dec.sv : (72,64) SECDED decoder and corrector
// =============================================================================

module rp_ecc_dec
  import rp_ecc_pkg::*;
(
    input  logic [ECC_CODE_W-1:0] codeword_i,
    output logic [ECC_DATA_W-1:0] data_o,
    output logic                  corrected_o,
    output logic                  uncorrectable_o
);

  logic [ ECC_DATA_W-1:0] data;
  logic [ECC_CHECK_W-1:0] check;
  logic [ECC_CHECK_W-1:0] syndrome;
  logic [ ECC_DATA_W-1:0] data_hit;
  logic [ECC_CHECK_W-1:0] check_hit;

  assign data  = codeword_i[ECC_DATA_W-1:0];
  assign check = codeword_i[ECC_CODE_W-1:ECC_DATA_W];

  // ---------------------------------------------------------------------------
  // Syndrome
  // ---------------------------------------------------------------------------

  for (genvar row = 0; row < ECC_CHECK_W; row++) begin : g_syndrome
    localparam logic [ECC_DATA_W-1:0] ROW_MASK = ecc_row_mask(ECC_ROW_W'(row));
    assign syndrome[row] = check[row] ^ (^(data & ROW_MASK));
  end

  // ---------------------------------------------------------------------------
  // Single-bit correction
  // ---------------------------------------------------------------------------

  for (genvar bit_index = 0; bit_index < ECC_DATA_W; bit_index++) begin : g_data_hit
    assign data_hit[bit_index] = (syndrome == ECC_COLUMN[bit_index]);
  end

  for (genvar row = 0; row < ECC_CHECK_W; row++) begin : g_check_hit
    assign check_hit[row] = (syndrome == ECC_CHECK_W'(1 << row));
  end

  assign data_o          = data ^ data_hit;
  assign corrected_o     = (|data_hit) | (|check_hit);
  assign uncorrectable_o = (|syndrome) & ~corrected_o;

endmodule

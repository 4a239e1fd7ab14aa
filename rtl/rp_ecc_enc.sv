// =============================================================================
// rp_ecc_enc.sv : (72,64) SECDED encoder
// =============================================================================

module rp_ecc_enc
  import rp_ecc_pkg::*;
(
    input  logic [ECC_DATA_W-1:0] data_i,
    output logic [ECC_CODE_W-1:0] codeword_o
);

  logic [ECC_CHECK_W-1:0] check;

  for (genvar row = 0; row < ECC_CHECK_W; row++) begin : g_check
    localparam logic [ECC_DATA_W-1:0] ROW_MASK = ecc_row_mask(ECC_ROW_W'(row));
    assign check[row] = ^(data_i & ROW_MASK);
  end

  assign codeword_o = {check, data_i};

endmodule

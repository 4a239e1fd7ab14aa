// =============================================================================
// rp_ecc_pkg.sv : (72,64) SECDED check matrix
// =============================================================================

package rp_ecc_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned ECC_DATA_W = 64;
  localparam int unsigned ECC_CHECK_W = 8;
  localparam int unsigned ECC_CODE_W = ECC_DATA_W + ECC_CHECK_W;
  localparam int unsigned ECC_ROW_W = $clog2(ECC_CHECK_W);

  // ---------------------------------------------------------------------------
  // Hsiao check matrix
  // ---------------------------------------------------------------------------
  // Column i gives the check bits that data bit i feeds. Bits 0 to 55 take
  // the 56 weight-3 columns in ascending order, bits 56 to 63 the rotations
  // of 8'h1f. Every check bit then covers 26 data bits, and every column has
  // odd weight, so a double error leaves an even, non-zero syndrome.

  localparam logic [ECC_DATA_W-1:0][ECC_CHECK_W-1:0] ECC_COLUMN = {
    8'h8f,
    8'hc7,
    8'he3,
    8'hf1,
    8'hf8,
    8'h7c,
    8'h3e,
    8'h1f,  // 63 .. 56
    8'he0,
    8'hd0,
    8'hb0,
    8'h70,
    8'hc8,
    8'ha8,
    8'h68,
    8'h98,  // 55 .. 48
    8'h58,
    8'h38,
    8'hc4,
    8'ha4,
    8'h64,
    8'h94,
    8'h54,
    8'h34,  // 47 .. 40
    8'h8c,
    8'h4c,
    8'h2c,
    8'h1c,
    8'hc2,
    8'ha2,
    8'h62,
    8'h92,  // 39 .. 32
    8'h52,
    8'h32,
    8'h8a,
    8'h4a,
    8'h2a,
    8'h1a,
    8'h86,
    8'h46,  // 31 .. 24
    8'h26,
    8'h16,
    8'h0e,
    8'hc1,
    8'ha1,
    8'h61,
    8'h91,
    8'h51,  // 23 .. 16
    8'h31,
    8'h89,
    8'h49,
    8'h29,
    8'h19,
    8'h85,
    8'h45,
    8'h25,  // 15 .. 8
    8'h15,
    8'h0d,
    8'h83,
    8'h43,
    8'h23,
    8'h13,
    8'h0b,
    8'h07  //  7 .. 0
  };

  // data bits that check bit `row` covers
  function automatic logic [ECC_DATA_W-1:0] ecc_row_mask(logic [ECC_ROW_W-1:0] row);
    logic [ECC_DATA_W-1:0] mask;
    for (int unsigned bit_index = 0; bit_index < ECC_DATA_W; bit_index++) begin
      mask[bit_index] = ECC_COLUMN[bit_index][row];
    end
    return mask;
  endfunction

endpackage

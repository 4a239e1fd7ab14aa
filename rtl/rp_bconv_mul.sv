// =============================================================================
// rp_bconv_mul.sv : 16x16 products and added rows in carry-save form
// =============================================================================

module rp_bconv_mul #(
    parameter  int unsigned A_W    = 64,
    parameter  int unsigned B_W    = 64,
    parameter  int unsigned OUT_W  = 128,
    parameter  int unsigned EXTRA  = 0,
    localparam int unsigned EXTRA_ROWS = (EXTRA > 0) ? EXTRA : 1
) (
    input  logic [       A_W-1:0]            a_i,
    input  logic [       B_W-1:0]            b_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the placeholder row when EXTRA is 0
    input  logic [EXTRA_ROWS-1:0][OUT_W-1:0] extra_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [     OUT_W-1:0]            sum_o,
    output logic [     OUT_W-1:0]            carry_o
);

  // sum_o + carry_o equals a_i b_i plus the extra rows modulo 2^OUT_W. Blocks
  // at or above OUT_W are left out.

  localparam int unsigned DIGIT = 16;
  localparam int unsigned A_DIGITS = A_W / DIGIT;
  localparam int unsigned B_DIGITS = B_W / DIGIT;
  localparam int unsigned BLOCK_ROWS = 2 * A_DIGITS;
  localparam int unsigned ROWS = BLOCK_ROWS + EXTRA;
  localparam int unsigned SPAN = OUT_W + 2 * DIGIT;

  // ---------------------------------------------------------------------------
  // 16x16 blocks
  // ---------------------------------------------------------------------------

  logic [A_DIGITS-1:0][B_DIGITS-1:0][2*DIGIT-1:0] block_products;

  for (genvar i = 0; i < A_DIGITS; i++) begin : g_a
    for (genvar j = 0; j < B_DIGITS; j++) begin : g_b
      if (DIGIT * (i + j) < OUT_W) begin : g_block
        rp_lane_mul16 u_block (
            .x_i      (a_i[DIGIT*i+:DIGIT]),
            .y_i      (b_i[DIGIT*j+:DIGIT]),
            .product_o(block_products[i][j])
        );
      end else begin : g_none
        assign block_products[i][j] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Placement
  // ---------------------------------------------------------------------------

  // Blocks (i, j) and (i, j + 2) touch without overlap, so one row holds
  // every block of one a digit and one parity of j.
  logic [BLOCK_ROWS-1:0][OUT_W-1:0] block_rows;
  logic [      ROWS-1:0][OUT_W-1:0] rows;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */  // bits above OUT_W are dropped
    logic [SPAN-1:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    block_rows = '0;
    for (int unsigned i = 0; i < A_DIGITS; i++) begin
      for (int unsigned j = 0; j < B_DIGITS; j++) begin
        if (DIGIT * (i + j) < OUT_W) begin
          wide = SPAN'(block_products[i][j]) << (DIGIT * (i + j));
          block_rows[2*i+j%2] = block_rows[2*i+j%2] | wide[OUT_W-1:0];
        end
      end
    end
  end

  if (EXTRA > 0) begin : g_extra
    assign rows = {extra_i, block_rows};
  end else begin : g_blocks
    assign rows = block_rows;
  end

  rp_lane_csa #(
      .ROWS (ROWS),
      .WIDTH(OUT_W)
  ) u_tree (
      .rows_i (rows),
      .sum_o  (sum_o),
      .carry_o(carry_o)
  );

endmodule

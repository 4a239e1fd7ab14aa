// =============================================================================
// rp_lane_mul16.sv : 16x16 partial product
// =============================================================================

module rp_lane_mul16 (
    input  logic [15:0] x_i,
    input  logic [15:0] y_i,
    output logic [31:0] product_o
);

  // a plain multiply, so synthesis maps its own multiplier
  assign product_o = 32'(x_i) * 32'(y_i);

endmodule

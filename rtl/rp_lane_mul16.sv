// =============================================================================
// rp_lane_mul16.sv : 16x16 partial product in carry-save form
// =============================================================================

module rp_lane_mul16 (
    input  logic [15:0] x_i,
    input  logic [15:0] y_i,
    output logic [31:0] sum_o,
    output logic [31:0] carry_o
);

  // sum_o + carry_o equals x_i * y_i exactly: no partial sum reaches 2^32,
  // so the tree never drops a carry.
  logic [15:0][31:0] rows;

  always_comb begin
    for (int unsigned row = 0; row < 16; row++) begin
      rows[row] = 32'(x_i & {16{y_i[row]}}) << row;
    end
  end

  rp_lane_csa #(
      .ROWS (16),
      .WIDTH(32)
  ) u_tree (
      .rows_i (rows),
      .sum_o  (sum_o),
      .carry_o(carry_o)
  );

endmodule

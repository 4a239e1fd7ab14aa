// =============================================================================
// rp_lane_add3.sv : three-operand adder through one carry-save level
// =============================================================================

module rp_lane_add3 #(
    parameter int unsigned WIDTH = 66
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    input  logic [WIDTH-1:0] c_i,
    input  logic             carry_i,
    output logic [WIDTH-1:0] sum_o
);

  // carry_i takes the free bit 0 of the carry row, which turns an inverted
  // operand into a subtrahend without a second carry input
  logic [WIDTH-1:0] half_sum;
  /* verilator lint_off UNUSEDSIGNAL */  // the top carry leaves the word
  logic [WIDTH-1:0] majority;
  /* verilator lint_on UNUSEDSIGNAL */

  assign half_sum = a_i ^ b_i ^ c_i;
  assign majority = (a_i & b_i) | (a_i & c_i) | (b_i & c_i);

  rp_lane_add #(
      .WIDTH(WIDTH)
  ) u_add (
      .a_i    (half_sum),
      .b_i    ({majority[WIDTH-2:0], carry_i}),
      .carry_i(1'b0),
      .sum_o  (sum_o)
  );

endmodule

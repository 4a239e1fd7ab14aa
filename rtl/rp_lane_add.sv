// =============================================================================
// rp_lane_add.sv : parallel-prefix adder
// =============================================================================

module rp_lane_add #(
    parameter int unsigned WIDTH = 64
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    input  logic             carry_i,
    output logic [WIDTH-1:0] sum_o
);

  // Kogge-Stone carry tree written out, so synthesis keeps log2(WIDTH) levels
  // instead of mapping the sum to a ripple chain. Group propagates of spans
  // that reach bit 0 are cleared by the shifts; they never feed a carry.
  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  logic [WIDTH-1:0] generate_bits [LEVELS+1];
  logic [WIDTH-1:0] propagate_bits[LEVELS+1];
  logic [WIDTH-1:0] half_sum;

  always_comb begin
    half_sum          = a_i ^ b_i;
    generate_bits[0]  = (a_i & b_i) | {{(WIDTH - 1) {1'b0}}, half_sum[0] & carry_i};
    propagate_bits[0] = half_sum;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      generate_bits[level+1]  = generate_bits[level] | (propagate_bits[level] & (generate_bits[level] << (1 << level)));
      propagate_bits[level+1] = propagate_bits[level] & (propagate_bits[level] << (1 << level));
    end
    sum_o = half_sum ^ {generate_bits[LEVELS][WIDTH-2:0], carry_i};
  end

endmodule

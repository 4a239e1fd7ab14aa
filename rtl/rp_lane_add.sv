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

  // The levels are kept in two variables of the block, not in arrays over the
  // levels, which a simulator would otherwise copy through a queue every cycle.
  always_comb begin
    logic [WIDTH-1:0] half_sum;
    logic [WIDTH-1:0] generate_bits;
    logic [WIDTH-1:0] propagate_bits;
    half_sum       = a_i ^ b_i;
    generate_bits  = (a_i & b_i) | {{(WIDTH - 1) {1'b0}}, half_sum[0] & carry_i};
    propagate_bits = half_sum;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      generate_bits  = generate_bits | (propagate_bits & (generate_bits << (1 << level)));
      propagate_bits = propagate_bits & (propagate_bits << (1 << level));
    end
    sum_o = half_sum ^ {generate_bits[WIDTH-2:0], carry_i};
  end

endmodule

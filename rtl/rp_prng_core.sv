// =============================================================================
// rp_prng_core.sv : SHAKE128 core, two streams in two stages
// =============================================================================

module rp_prng_core #(
  parameter int unsigned PHASE = 0
) (
  input  logic          clk_i,
  /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
  input  logic          rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic          load_i,
  input  logic [1599:0] absorbed_i,
  output logic          boundary_o,
  output logic          stream_o,
  output logic [1599:0] state_o
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned ROUNDS = 24;
  localparam int unsigned LAST_PAIR = ROUNDS - 2;

  // Each core starts two phases of a 12-cycle permutation after the one before,
  // so exactly one stream of the six cores reaches its boundary in every cycle.
  localparam logic [4:0] RESET_ROUND_A = 5'((4 * PHASE) % ROUNDS);
  localparam logic [4:0] RESET_ROUND_B = 5'((4 * PHASE + 2) % ROUNDS);

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------

  logic [1599:0] a_state_q;
  logic [   4:0] a_round_q;
  logic          a_stream_q;
  logic [1599:0] b_state_q;
  logic [   4:0] b_round_q;
  logic          b_stream_q;
  logic [1599:0] a_next;
  logic [1599:0] b_next;

  rp_prng_round u_round_a (
    .state_i(a_state_q),
    .round_i(a_round_q),
    .state_o(a_next)
  );

  rp_prng_round u_round_b (
    .state_i(b_state_q),
    .round_i(b_round_q),
    .state_o(b_next)
  );

  assign boundary_o = (b_round_q == 5'(LAST_PAIR));
  assign stream_o   = b_stream_q;
  assign state_o    = b_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_round_q  <= RESET_ROUND_A;
      a_stream_q <= 1'b0;
      b_round_q  <= RESET_ROUND_B;
      b_stream_q <= 1'b1;
    end else begin
      b_round_q  <= a_round_q + 5'd2;
      b_stream_q <= a_stream_q;
      a_round_q  <= boundary_o ? 5'd0 : b_round_q + 5'd2;
      a_stream_q <= b_stream_q;
    end
  end

  // the state needs no reset, because a stream is loaded before it is read
  always_ff @(posedge clk_i) begin
    b_state_q <= a_next;
    a_state_q <= (boundary_o && load_i) ? absorbed_i : b_next;
  end

`ifndef SYNTHESIS
  load_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> boundary_o);

  rounds_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (a_round_q[1:0] == 2'd0) && (b_round_q[1:0] == 2'd2) && (a_round_q < 5'(ROUNDS))
    && (b_round_q < 5'(ROUNDS)));

  streams_alternate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) a_stream_q != b_stream_q);
`endif

endmodule

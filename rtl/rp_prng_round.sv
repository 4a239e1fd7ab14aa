// =============================================================================
// rp_prng_round.sv : two Keccak-f[1600] rounds
// =============================================================================

module rp_prng_round (
  input  logic [1599:0] state_i,
  input  logic [   4:0] round_i,
  output logic [1599:0] state_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = 25;
  localparam int unsigned ROUNDS = 24;

  typedef logic [LANES-1:0][63:0] lanes_t;

  localparam logic [ROUNDS-1:0][63:0] ROUND_CONSTANT = {
    64'h8000000080008008, 64'h0000000080000001, 64'h8000000000008080, 64'h8000000080008081,
    64'h800000008000000A, 64'h000000000000800A, 64'h8000000000000080, 64'h8000000000008002,
    64'h8000000000008003, 64'h8000000000008089, 64'h800000000000008B, 64'h000000008000808B,
    64'h000000008000000A, 64'h0000000080008009, 64'h0000000000000088, 64'h000000000000008A,
    64'h8000000000008009, 64'h8000000080008081, 64'h0000000080000001, 64'h000000000000808B,
    64'h8000000080008000, 64'h800000000000808A, 64'h0000000000008082, 64'h0000000000000001
  };

  // rotation of lane x + 5y
  localparam int unsigned ROTATION[LANES] = '{
     0,  1, 62, 28, 27,
    36, 44,  6, 55, 20,
     3, 10, 43, 25, 39,
    41, 45, 15, 21,  8,
    18,  2, 61, 56, 14
  };

  function automatic logic [63:0] rotate(logic [63:0] value, int unsigned amount);
    return (amount == 0) ? value : ((value << amount) | (value >> (64 - amount)));
  endfunction

  function automatic lanes_t keccak_round(lanes_t state, logic [63:0] round_constant);
    logic   [4:0][63:0] column;
    logic   [4:0][63:0] theta;
    lanes_t             mixed;
    lanes_t             moved;
    lanes_t             result;

    // theta
    for (int unsigned x = 0; x < 5; x++) begin
      column[x] = state[x] ^ state[x+5] ^ state[x+10] ^ state[x+15] ^ state[x+20];
    end
    for (int unsigned x = 0; x < 5; x++) begin
      theta[x] = column[(x+4)%5] ^ rotate(column[(x+1)%5], 1);
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      mixed[lane] = state[lane] ^ theta[lane%5];
    end

    // rho and pi
    for (int unsigned x = 0; x < 5; x++) begin
      for (int unsigned y = 0; y < 5; y++) begin
        moved[y+5*((2*x+3*y)%5)] = rotate(mixed[x+5*y], ROTATION[x+5*y]);
      end
    end

    // chi and iota
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      result[lane] = moved[lane]
          ^ (~moved[(lane%5+1)%5+5*(lane/5)] & moved[(lane%5+2)%5+5*(lane/5)]);
    end
    result[0] = result[0] ^ round_constant;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Round pair
  // ---------------------------------------------------------------------------

  lanes_t      first;
  logic [63:0] first_constant;
  logic [63:0] second_constant;

  always_comb begin
    first_constant  = '0;
    second_constant = '0;
    for (int unsigned round = 0; round < ROUNDS; round += 2) begin
      if (round_i == 5'(round)) begin
        first_constant  = ROUND_CONSTANT[round];
        second_constant = ROUND_CONSTANT[round+1];
      end
    end
    first   = keccak_round(state_i, first_constant);
    state_o = keccak_round(first, second_constant);
  end

endmodule

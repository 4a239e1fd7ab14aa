// =============================================================================
// rp_twf_mul.sv : Montgomery multipliers sharing one modulus, canonical out
// =============================================================================

module rp_twf_mul #(
    parameter  int unsigned WIDTH = 64,
    parameter  int unsigned COUNT = 1,
    localparam int unsigned LAT   = rp_ntt_pkg::TWF_MUL_LAT
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        valid_i,
    input  logic [WIDTH-1:0]            q_i,
    input  logic [WIDTH-1:0]            qinv_i,   // -q^-1 mod 2^WIDTH
    input  logic [WIDTH-1:0]            b_i,      // shared operand
    input  logic [COUNT-1:0][WIDTH-1:0] a_i,
    output logic                        valid_o,
    output logic [COUNT-1:0][WIDTH-1:0] p_o       // a * b / 2^WIDTH mod q, LAT cycles later
);

  // ---------------------------------------------------------------------------
  // Shared control and modulus
  // ---------------------------------------------------------------------------
  // q_q[k] and qinv_q[k] hold the operands presented k + 1 cycles ago. The
  // product takes qinv one cycle and q three cycles after its operands.

  localparam int unsigned Q_TAPS = LAT - 1;

  logic [  LAT-1:0] valid_q;
  logic [WIDTH-1:0] b_q;
  logic [WIDTH-1:0] q_q     [Q_TAPS];
  logic [WIDTH-1:0] qinv_q  [     2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAT-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    b_q       <= b_i;
    q_q[0]    <= q_i;
    qinv_q[0] <= qinv_i;
    qinv_q[1] <= qinv_q[0];
    for (int unsigned tap = 1; tap < Q_TAPS; tap++) begin
      q_q[tap] <= q_q[tap-1];
    end
  end

  assign valid_o = valid_q[LAT-1];

  // ---------------------------------------------------------------------------
  // Product lanes: u in [0, 2q), then one conditional subtract
  // ---------------------------------------------------------------------------

  for (genvar lane = 0; lane < COUNT; lane++) begin : g_lane
    logic [WIDTH-1:0] a_q;
    logic [WIDTH-1:0] u;
    logic [  WIDTH:0] difference;
    logic [WIDTH-1:0] p_q;

    always_ff @(posedge clk_i) begin
      a_q <= a_i[lane];
    end

    rp_mont #(
        .WIDTH     (WIDTH),
        .OUTPUT_REG(1'b1)
    ) u_mont (
        .clk_i (clk_i),
        .x_i   (a_q),
        .y_i   (b_q),
        .qinv_i(qinv_q[1]),
        .q_i   (q_q[3]),
        .u_o   (u)
    );

    // u - q by a prefix adder; a borrow keeps u
    rp_lane_add #(
        .WIDTH(WIDTH + 1)
    ) u_reduce (
        .a_i    ({1'b0, u}),
        .b_i    (~{1'b0, q_q[Q_TAPS-1]}),
        .carry_i(1'b1),
        .sum_o  (difference)
    );

    always_ff @(posedge clk_i) begin
      p_q <= difference[WIDTH] ? u : difference[WIDTH-1:0];
    end

    assign p_o[lane] = p_q;
  end

endmodule

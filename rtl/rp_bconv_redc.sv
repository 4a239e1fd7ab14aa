// =============================================================================
// rp_bconv_redc.sv : one pipelined Montgomery reduction
// =============================================================================

module rp_bconv_redc #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned T_W = 134,
    parameter int unsigned SUM_W = 135,  // holds t + m p without loss
    localparam int unsigned OUT_W = SUM_W - WIDTH
) (
    input  logic             clk_i,
    input  logic [  T_W-1:0] t_i,
    input  logic [WIDTH-1:0] qinv_i,   // with t_i
    input  logic [WIDTH-1:0] prime_i,  // two cycles after t_i
    output logic [OUT_W-1:0] result_o  // (t + m p) / R, 3 + chunks(OUT_W) cycles after t_i
);

  import rp_bconv_ctl_pkg::*;

  // ---------------------------------------------------------------------------
  // m = t qinv mod R
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] m_sum;
  logic [WIDTH-1:0] m_carry;
  logic [WIDTH-1:0] m_sum_q;
  logic [WIDTH-1:0] m_carry_q;
  logic [WIDTH-1:0] m_value;
  logic [WIDTH-1:0] m_q;
  logic [  T_W-1:0] t_q       [2];

  rp_bconv_mul #(
      .A_W  (WIDTH),
      .B_W  (WIDTH),
      .OUT_W(WIDTH)
  ) u_m_mul (
      .a_i    (t_i[WIDTH-1:0]),
      .b_i    (qinv_i),
      .extra_i('0),
      .sum_o  (m_sum),
      .carry_o(m_carry)
  );

  always_ff @(posedge clk_i) begin
    m_sum_q   <= m_sum;
    m_carry_q <= m_carry;
    t_q[0]    <= t_i;
    t_q[1]    <= t_q[0];
    m_q       <= m_value;
  end

  rp_lane_add #(
      .WIDTH(WIDTH)
  ) u_m_add (
      .a_i    (m_sum_q),
      .b_i    (m_carry_q),
      .carry_i(1'b0),
      .sum_o  (m_value)
  );

  // ---------------------------------------------------------------------------
  // t + m p
  // ---------------------------------------------------------------------------

  logic [SUM_W-1:0] total_sum;
  /* verilator lint_off UNUSEDSIGNAL */  // its low half is implied by the sum row
  logic [SUM_W-1:0] total_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OUT_W-1:0] high_sum_q;
  logic [OUT_W-1:0] high_carry_q;
  logic             low_carry_q;

  rp_bconv_mul #(
      .A_W  (WIDTH),
      .B_W  (WIDTH),
      .OUT_W(SUM_W),
      .EXTRA(1)
  ) u_mp_mul (
      .a_i    (m_q),
      .b_i    (prime_i),
      .extra_i(SUM_W'(t_q[1])),
      .sum_o  (total_sum),
      .carry_o(total_carry)
  );

  // The low halves of the two rows add up to 0 or R, because t + m p is a
  // multiple of R, so the carry into the high half is set exactly when the
  // low half of the sum row is not zero.
  always_ff @(posedge clk_i) begin
    high_sum_q   <= total_sum[SUM_W-1:WIDTH];
    high_carry_q <= total_carry[SUM_W-1:WIDTH];
    low_carry_q  <= |total_sum[WIDTH-1:0];
  end

  rp_bconv_padd #(
      .WIDTH(OUT_W),
      .CHUNK(CHUNK)
  ) u_high_add (
      .clk_i  (clk_i),
      .a_i    (high_sum_q),
      .b_i    (high_carry_q),
      .carry_i(low_carry_q),
      .sum_o  (result_o)
  );

endmodule

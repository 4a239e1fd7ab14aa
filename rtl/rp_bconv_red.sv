// =============================================================================
// rp_bconv_red.sv : two Montgomery reductions of a lazy target sum
// =============================================================================

module rp_bconv_red #(
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned ACC_W = rp_bconv_ctl_pkg::acc_w(WIDTH),
    localparam int unsigned LAT   = rp_bconv_ctl_pkg::red_lat(WIDTH)
) (
    input  logic                        clk_i,
    input  logic [ACC_W-1:0]            t_sum_i,
    input  logic [ACC_W-1:0]            t_carry_i,
    input  logic                        negate_i,
    /* verilator lint_off UNUSEDSIGNAL */  // each stage reads the constants it needs
    input  logic [    LAT:0][WIDTH-1:0] prime_i,    // entry k: the constant k cycles after t
    input  logic [    LAT:0][WIDTH-1:0] qinv_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [WIDTH-1:0]            result_o    // [t R^-2] mod p, or p minus it, LAT cycles after t
);

  import rp_bconv_ctl_pkg::*;

  localparam int unsigned FIRST = r_first(WIDTH);
  localparam int unsigned SECOND = r_second(WIDTH);
  localparam int unsigned FINAL = r_final(WIDTH);
  localparam int unsigned T1_W = ACC_W + 1 - WIDTH;
  localparam int unsigned ONE_W = ACC_W + 1;
  localparam int unsigned TWO_W = 2 * WIDTH + 1;

  // ---------------------------------------------------------------------------
  // Lazy sum resolved
  // ---------------------------------------------------------------------------

  logic [ACC_W-1:0] t_value;

  rp_bconv_padd #(
      .WIDTH(ACC_W),
      .CHUNK(CHUNK)
  ) u_t_add (
      .clk_i  (clk_i),
      .a_i    (t_sum_i),
      .b_i    (t_carry_i),
      .carry_i(1'b0),
      .sum_o  (t_value)
  );

  // ---------------------------------------------------------------------------
  // First reduction
  // ---------------------------------------------------------------------------

  logic [T1_W-1:0] t1_value;

  rp_bconv_redc #(
      .WIDTH(WIDTH),
      .T_W  (ACC_W),
      .SUM_W(ONE_W)
  ) u_first (
      .clk_i   (clk_i),
      .t_i     (t_value),
      .qinv_i  (qinv_i[FIRST]),
      .prime_i (prime_i[FIRST+2]),
      .result_o(t1_value)
  );

  // ---------------------------------------------------------------------------
  // Second reduction
  // ---------------------------------------------------------------------------

  logic [WIDTH:0] t2_value;

  rp_bconv_redc #(
      .WIDTH(WIDTH),
      .T_W  (T1_W),
      .SUM_W(TWO_W)
  ) u_second (
      .clk_i   (clk_i),
      .t_i     (t1_value),
      .qinv_i  (qinv_i[SECOND]),
      .prime_i (prime_i[SECOND+2]),
      .result_o(t2_value)
  );

  // ---------------------------------------------------------------------------
  // Canonical result and lift negation
  // ---------------------------------------------------------------------------

  logic [WIDTH+1:0] difference;
  logic [WIDTH-1:0] reduced_q;
  logic [WIDTH-1:0] negated;
  logic [  FINAL:0] negate_q;

  rp_lane_add #(
      .WIDTH(WIDTH + 2)
  ) u_final_sub (
      .a_i    ({1'b0, t2_value}),
      .b_i    (~{2'b00, prime_i[FINAL]}),
      .carry_i(1'b1),
      .sum_o  (difference)
  );

  always_ff @(posedge clk_i) begin
    negate_q  <= {negate_q[FINAL-1:0], negate_i};
    reduced_q <= difference[WIDTH+1] ? t2_value[WIDTH-1:0] : difference[WIDTH-1:0];
  end

  rp_lane_add #(
      .WIDTH(WIDTH)
  ) u_negate (
      .a_i    (prime_i[FINAL+1]),
      .b_i    (~reduced_q),
      .carry_i(1'b1),
      .sum_o  (negated)
  );

  always_ff @(posedge clk_i) begin
    result_o <= (negate_q[FINAL] && reduced_q != '0) ? negated : reduced_q;
  end

endmodule

// =============================================================================
// rp_bconv_col.sv : one multiply-accumulate column of the conversion array
// =============================================================================

module rp_bconv_col #(
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned F_LAST = rp_bconv_ctl_pkg::f_v_write(WIDTH),
    localparam int unsigned S_LAST = rp_bconv_ctl_pkg::s_out(WIDTH)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,  // sampled by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */  // each stage reads the fields it needs
    input  rp_bconv_ctl_pkg::rp_bconv_front_t [ F_LAST:0] front_i,
    input  rp_bconv_ctl_pkg::rp_bconv_back_t  [ S_LAST:0] back_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              [WIDTH-1:0] x_low_i,
    input  logic                              [WIDTH-1:0] x_high_i,
    output logic                              [WIDTH-1:0] y_o,
    input  logic                              [WIDTH-1:0] y_i,
    input  logic                              [WIDTH-1:0] key_i,
    input  logic                              [WIDTH-1:0] const_i,
    input  logic                              [WIDTH-1:0] const_neg_i,
    input  logic                              [WIDTH-1:0] const_side_i,
    input  logic                              [WIDTH-1:0] const_extra_i,
    output logic                              [WIDTH-1:0] result_o
);

  import rp_bconv_pkg::*;
  import rp_bconv_ctl_pkg::*;

  localparam int unsigned F_QINV = 1;
  localparam int unsigned F_PRIME = 3;
  localparam int unsigned F_CANON = 6;
  localparam int unsigned F_Y = 7;
  localparam int unsigned ACC_W = acc_w(WIDTH);
  localparam int unsigned PROD_W = est_prod_w(WIDTH);
  localparam int unsigned EST_W = est_w(WIDTH);
  localparam int unsigned V_W = v_w(WIDTH);
  localparam int unsigned F_ACC = f_acc(WIDTH);
  localparam int unsigned F_BIAS = f_bias(WIDTH);
  localparam int unsigned F_V = f_v(WIDTH);
  localparam int unsigned RED_LAT = red_lat(WIDTH);
  localparam int unsigned SIDE_W = 16;

  // ---------------------------------------------------------------------------
  // y = x ymul R^-1 mod s
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] x_in;
  logic [WIDTH-1:0] product;
  logic [F_CANON-1:0][WIDTH-1:0] x_delay_q;  // packed, so that it shifts as one word in simulation

  assign x_in = front_i[0].high ? x_high_i : x_low_i;

  rp_mont #(
      .WIDTH(WIDTH)
  ) u_y_mul (
      .clk_i (clk_i),
      .x_i   (x_in),
      .y_i   (front_i[0].ymul[WIDTH-1:0]),
      .qinv_i(front_i[F_QINV].qinv[WIDTH-1:0]),
      .q_i   (front_i[F_PRIME].prime[WIDTH-1:0]),
      .u_o   (product)
  );

  always_ff @(posedge clk_i) begin
    x_delay_q[0] <= x_in;
    for (int unsigned stage = 1; stage < F_CANON; stage++) begin
      x_delay_q[stage] <= x_delay_q[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Canonical y, lift compare
  // ---------------------------------------------------------------------------

  logic             multiplied;
  logic [WIDTH-1:0] y_raw;
  logic [  WIDTH:0] y_minus_s;
  logic [WIDTH-1:0] y_q;
  logic [WIDTH+1:0] s_minus_twice;
  logic [WIDTH-1:0] s_minus_y;
  logic [WIDTH-1:0] y_z_q;
  logic [WIDTH-1:0] s_minus_y_q;
  logic             lift_v_q;

  // aux rows of the integer passes are taken as read
  assign multiplied = ((front_i[F_CANON].mode == BMODE_EXT) || integer_mode(front_i[F_CANON].mode))
      && !front_i[F_CANON].aux;
  assign y_raw = multiplied ? product : x_delay_q[F_CANON-1];

  rp_lane_add #(
      .WIDTH(WIDTH + 1)
  ) u_canon_sub (
      .a_i    ({1'b0, y_raw}),
      .b_i    (~{1'b0, front_i[F_CANON].prime[WIDTH-1:0]}),
      .carry_i(1'b1),
      .sum_o  (y_minus_s)
  );

  always_ff @(posedge clk_i) begin
    y_q <= (multiplied && !y_minus_s[WIDTH]) ? y_minus_s[WIDTH-1:0] : y_raw;
  end

  rp_lane_add #(
      .WIDTH(WIDTH + 2)
  ) u_lift_cmp (
      .a_i    ({2'b00, front_i[F_Y].prime[WIDTH-1:0]}),
      .b_i    (~{1'b0, y_q, 1'b0}),
      .carry_i(1'b1),
      .sum_o  (s_minus_twice)
  );

  rp_lane_add #(
      .WIDTH(WIDTH)
  ) u_lift_sub (
      .a_i    (front_i[F_Y].prime[WIDTH-1:0]),
      .b_i    (~y_q),
      .carry_i(1'b1),
      .sum_o  (s_minus_y)
  );

  always_ff @(posedge clk_i) begin
    y_z_q       <= y_q;
    s_minus_y_q <= s_minus_y;
    lift_v_q    <= s_minus_twice[WIDTH+1];
  end

  logic lift_write;

  assign lift_write = front_i[F_Z].valid && (front_i[F_Z].mode == BMODE_LIFT);
  assign y_o = (lift_write && lift_v_q) ? s_minus_y_q : y_z_q;

  // ---------------------------------------------------------------------------
  // Estimate term
  // ---------------------------------------------------------------------------

  // theta' is signed: its sign row subtracts y 2^128 and the resolve adder
  // takes the missing 1 as its carry.
  logic              est_negative;
  logic              est_negative_q;
  logic [PROD_W-1:0] est_sum;
  logic [PROD_W-1:0] est_carry;
  logic [PROD_W-1:0] est_sum_q;
  logic [PROD_W-1:0] est_carry_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the fraction bits below the floor
  logic [PROD_W-1:0] est_product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign est_negative = (front_i[F_Y].mode == BMODE_TQ) && front_i[F_Y].est[EST_C_W-1];

  rp_bconv_mul #(
      .A_W  (WIDTH),
      .B_W  (EST_C_W),
      .OUT_W(PROD_W),
      .EXTRA(1)
  ) u_est_mul (
      .a_i    (y_q),
      .b_i    (front_i[F_Y].est),
      .extra_i(est_negative ? ~(PROD_W'({y_q, {EST_C_W{1'b0}}})) : '0),
      .sum_o  (est_sum),
      .carry_o(est_carry)
  );

  always_ff @(posedge clk_i) begin
    est_sum_q      <= est_sum;
    est_carry_q    <= est_carry;
    est_negative_q <= est_negative;
  end

  rp_bconv_padd #(
      .WIDTH(PROD_W),
      .CHUNK(CHUNK)
  ) u_est_add (
      .clk_i  (clk_i),
      .a_i    (est_sum_q),
      .b_i    (est_carry_q),
      .carry_i(est_negative_q),
      .sum_o  (est_product)
  );

  // ---------------------------------------------------------------------------
  // Estimate sum, one per coefficient of the column
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads the fields it needs
  rp_bconv_front_t             at_acc;
  rp_bconv_front_t             at_bias;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        estimated;
  logic            [EST_W-1:0] term;
  logic            [EST_W-1:0] est_acc_sum_q  [2];
  logic            [EST_W-1:0] est_acc_carry_q[2];
  logic            [EST_W-1:0] est_next_sum;
  logic            [EST_W-1:0] est_next_carry;
  logic            [EST_W-1:0] bias_sum;
  logic            [EST_W-1:0] bias_carry;
  logic            [EST_W-1:0] bias_sum_q;
  logic            [EST_W-1:0] bias_carry_q;

  assign at_acc    = front_i[F_ACC];
  assign at_bias   = front_i[F_BIAS];
  assign estimated = at_acc.valid && !at_acc.aux && has_estimate(at_acc.mode);

  // floor(y rho / 2^64), or floor(x theta / 2^63) toward minus infinity
  always_comb begin
    if (at_acc.mode == BMODE_TQ) begin
      term = EST_W'($signed(est_product[PROD_W-1:63]));
    end else begin
      term = EST_W'($signed(est_product[PROD_W-1:64]));
    end
  end

  rp_lane_csa #(
      .ROWS (3),
      .WIDTH(EST_W)
  ) u_est_acc (
      .rows_i ({est_acc_sum_q[at_acc.high], est_acc_carry_q[at_acc.high], term}),
      .sum_o  (est_next_sum),
      .carry_o(est_next_carry)
  );

  always_ff @(posedge clk_i) begin
    if (estimated) begin
      est_acc_sum_q[at_acc.high]   <= at_acc.first ? term : est_next_sum;
      est_acc_carry_q[at_acc.high] <= at_acc.first ? '0 : est_next_carry;
    end
  end

  rp_lane_csa #(
      .ROWS (3),
      .WIDTH(EST_W)
  ) u_bias (
      .rows_i ({est_acc_sum_q[at_bias.high], est_acc_carry_q[at_bias.high], EST_W'(64'h8000_0000_0000_0000)}),
      .sum_o  (bias_sum),
      .carry_o(bias_carry)
  );

  always_ff @(posedge clk_i) begin
    bias_sum_q   <= bias_sum;
    bias_carry_q <= bias_carry;
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the fraction bits of U
  logic [EST_W-1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  rp_bconv_padd #(
      .WIDTH(EST_W),
      .CHUNK(CHUNK)
  ) u_round_add (
      .clk_i  (clk_i),
      .a_i    (bias_sum_q),
      .b_i    (bias_carry_q),
      .carry_i(1'b0),
      .sum_o  (rounded)
  );

  // ---------------------------------------------------------------------------
  // v and its magnitude
  // ---------------------------------------------------------------------------

  logic [V_W-1:0] v_signed;
  logic           v_negative;
  logic [V_W-1:0] v_magnitude;
  logic [V_W-1:0] v_magnitude_q;
  logic           v_negative_q;

  assign v_signed   = rounded[EST_W-1:64];
  assign v_negative = (front_i[F_V].mode == BMODE_TQ) && v_signed[V_W-1];

  rp_lane_add #(
      .WIDTH(V_W)
  ) u_v_abs (
      .a_i    (v_negative ? ~v_signed : v_signed),
      .b_i    ('0),
      .carry_i(v_negative),
      .sum_o  (v_magnitude)
  );

  always_ff @(posedge clk_i) begin
    v_magnitude_q <= v_magnitude;
    v_negative_q  <= v_negative;
  end

  // ---------------------------------------------------------------------------
  // v buffer, one entry per block buffer and coefficient
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */  // the channel stages read the fields they need
  rp_bconv_back_t             at_low;
  rp_bconv_back_t             at_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [LOW_W-1:0] low_sum;
  logic           [LOW_W-1:0] low_sum_q;
  logic           [LOW_W-1:0] low_mask;
  logic           [LOW_W-1:0] channel_lift_u;
  logic                       channel_lift_negative;
  logic                       channel_lift_write;
  logic           [WIDTH+1:0] sk_difference;
  logic                       channel_sk_negative;
  logic                       channel_sk_write;

  /* verilator lint_off UNUSEDSIGNAL */
  rp_bconv_front_t           at_v_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      v_write;
  logic            [V_W-1:0] v_mag_q    [BUFFERS][2];
  logic                      v_neg_q    [BUFFERS][2];

  assign at_v_write = front_i[F_LAST];
  assign v_write = at_v_write.valid && at_v_write.last_src && !at_v_write.aux && has_estimate(at_v_write.mode);

  always_ff @(posedge clk_i) begin
    if (v_write) begin
      v_mag_q[at_v_write.buffer][at_v_write.high] <= v_magnitude_q;
      v_neg_q[at_v_write.buffer][at_v_write.high] <= v_negative_q;
    end
    if (lift_write) begin
      v_mag_q[front_i[F_Z].buffer][front_i[F_Z].high] <= V_W'(lift_v_q);
      v_neg_q[front_i[F_Z].buffer][front_i[F_Z].high] <= 1'b0;
    end
    if (channel_lift_write) begin
      v_mag_q[at_low.buffer][at_low.high] <= V_W'(channel_lift_u);
      v_neg_q[at_low.buffer][at_low.high] <= channel_lift_negative;
    end
    if (channel_sk_write) begin
      v_mag_q[at_out.buffer][at_out.high] <= V_W'(result_o);
      v_neg_q[at_out.buffer][at_out.high] <= channel_sk_negative;
    end
  end

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  rp_bconv_back_t              at_operand;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [ WIDTH-1:0] y_ram_q;
  logic           [ WIDTH-1:0] key_ram_q;
  logic                        key_operand;
  logic           [   V_W-1:0] operand_v;
  logic                        operand_neg;
  logic           [ WIDTH-1:0] data_q;
  logic           [ WIDTH-1:0] constant_q;
  logic           [SIDE_W-1:0] side_data_q;
  logic           [ WIDTH-1:0] side_constant_q;
  logic           [ WIDTH-1:0] extra_q;
  logic                        integer_v;
  logic                        lift_negate_q;

  assign at_operand  = back_i[S_OPERAND];
  assign key_operand = (at_operand.mode == BMODE_IP) && (at_operand.term == TERM_SRC);
  assign integer_v   = rp_bconv_has_channel(at_operand.mode) && (at_operand.term == TERM_VLO);

  // The last buffer is picked by the high bit alone, so no select passes the end.
  always_comb begin
    if (at_operand.buffer[1]) begin
      operand_v   = v_mag_q[2][at_operand.high];
      operand_neg = v_neg_q[2][at_operand.high];
    end else if (at_operand.buffer[0]) begin
      operand_v   = v_mag_q[1][at_operand.high];
      operand_neg = v_neg_q[1][at_operand.high];
    end else begin
      operand_v   = v_mag_q[0][at_operand.high];
      operand_neg = v_neg_q[0][at_operand.high];
    end
  end

  always_ff @(posedge clk_i) begin
    y_ram_q   <= y_i;
    key_ram_q <= key_i;
    unique case (at_operand.term)
      TERM_VLO: data_q <= operand_v[WIDTH-1:0];
      TERM_VHI: data_q <= WIDTH'(operand_v[V_W-1:WIDTH]);
      default:  data_q <= y_ram_q;
    endcase
    if (key_operand) begin
      constant_q <= key_ram_q;
    end else begin
      constant_q <= (at_operand.term inside {TERM_VLO, TERM_VHI} && operand_neg && !integer_v) ? const_neg_i : const_i;
    end
    extra_q <= (integer_v && operand_neg) ? const_extra_i : '0;
    lift_negate_q <= (at_operand.mode == BMODE_LIFT) && operand_v[0];
    side_data_q   <= (at_operand.mode == BMODE_EXT) ? operand_v[SIDE_W-1:0] : '0;
    side_constant_q <= (at_operand.mode == BMODE_EXT) ? const_side_i : '0;
  end

  // ---------------------------------------------------------------------------
  // Product and lazy accumulation
  // ---------------------------------------------------------------------------

  // The v term of an integer target is u corr_b, plus aux_b = [-m K R^2] when
  // v = u - m is negative, added as one more row of the product tree.

  logic [ACC_W-1:0] mac_sum;
  logic [ACC_W-1:0] mac_carry;
  logic [ACC_W-1:0] mac_sum_q;
  logic [ACC_W-1:0] mac_carry_q;
  logic             lift_negate_acc_q;

  rp_bconv_mul #(
      .A_W  (WIDTH),
      .B_W  (WIDTH),
      .OUT_W(ACC_W),
      .EXTRA(1)
  ) u_mac_mul (
      .a_i    (data_q),
      .b_i    (constant_q),
      .extra_i(ACC_W'(extra_q)),
      .sum_o  (mac_sum),
      .carry_o(mac_carry)
  );

  // BMODE_EXT has v of at most 64, so v corr_b comes from a narrow multiplier
  // of its own and starts each target sum, and takes no term cycle.
  logic [ACC_W-1:0] side_sum;
  logic [ACC_W-1:0] side_carry;
  logic [ACC_W-1:0] side_sum_q;
  logic [ACC_W-1:0] side_carry_q;

  rp_bconv_mul #(
      .A_W  (SIDE_W),
      .B_W  (WIDTH),
      .OUT_W(ACC_W)
  ) u_side_mul (
      .a_i    (side_data_q),
      .b_i    (side_constant_q),
      .extra_i('0),
      .sum_o  (side_sum),
      .carry_o(side_carry)
  );

  always_ff @(posedge clk_i) begin
    mac_sum_q         <= mac_sum;
    mac_carry_q       <= mac_carry;
    side_sum_q        <= side_sum;
    side_carry_q      <= side_carry;
    lift_negate_acc_q <= lift_negate_q;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  rp_bconv_back_t             at_acc_back;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       shifted;
  logic           [ACC_W-1:0] acc_sum_q         [2];
  logic           [ACC_W-1:0] acc_carry_q       [2];
  logic           [ACC_W-1:0] acc_base_sum;
  logic           [ACC_W-1:0] acc_base_carry;
  logic           [ACC_W-1:0] acc_next_sum;
  logic           [ACC_W-1:0] acc_next_carry;
  logic                       lift_negate_red_q;

  assign at_acc_back    = back_i[S_ACC];
  assign shifted        = (at_acc_back.term == TERM_VHI);
  assign acc_base_sum   = at_acc_back.first ? side_sum_q : acc_sum_q[at_acc_back.high];
  assign acc_base_carry = at_acc_back.first ? side_carry_q : acc_carry_q[at_acc_back.high];

  rp_lane_csa #(
      .ROWS (4),
      .WIDTH(ACC_W)
  ) u_acc (
      .rows_i({
        acc_base_sum,
        acc_base_carry,
        shifted ? (mac_sum_q << WIDTH) : mac_sum_q,
        shifted ? (mac_carry_q << WIDTH) : mac_carry_q
      }),
      .sum_o(acc_next_sum),
      .carry_o(acc_next_carry)
  );

  always_ff @(posedge clk_i) begin
    if (at_acc_back.valid) begin
      acc_sum_q[at_acc_back.high]   <= acc_next_sum;
      acc_carry_q[at_acc_back.high] <= acc_next_carry;
    end
    lift_negate_red_q <= lift_negate_acc_q;
  end

  // ---------------------------------------------------------------------------
  // Reduction
  // ---------------------------------------------------------------------------

  logic [RED_LAT:0][WIDTH-1:0] red_prime;
  logic [RED_LAT:0][WIDTH-1:0] red_qinv;

  always_comb begin
    for (int unsigned stage = 0; stage <= RED_LAT; stage++) begin
      red_prime[stage] = back_i[S_RED+stage].prime[WIDTH-1:0];
      red_qinv[stage]  = back_i[S_RED+stage].qinv[WIDTH-1:0];
    end
  end

  rp_bconv_red #(
      .WIDTH(WIDTH)
  ) u_red (
      .clk_i    (clk_i),
      .t_sum_i  (acc_sum_q[back_i[S_RED].high]),
      .t_carry_i(acc_carry_q[back_i[S_RED].high]),
      .negate_i (lift_negate_red_q),
      .prime_i  (red_prime),
      .qinv_i   (red_qinv),
      .result_o (result_o)
  );

  // ---------------------------------------------------------------------------
  // Redundant channel into v
  // ---------------------------------------------------------------------------

  // ILIFT keeps the low lift_e bits of the plain channel sum, which a narrow
  // adder resolves beside the reducer.
  rp_lane_add #(
      .WIDTH(LOW_W)
  ) u_low_add (
      .a_i    (acc_sum_q[back_i[S_RED].high][LOW_W-1:0]),
      .b_i    (acc_carry_q[back_i[S_RED].high][LOW_W-1:0]),
      .carry_i(1'b0),
      .sum_o  (low_sum)
  );

  always_ff @(posedge clk_i) begin
    low_sum_q <= low_sum;
  end

  assign at_low                = back_i[S_RED+1];
  assign low_mask              = ~({LOW_W{1'b1}} << at_low.lift_e);
  assign channel_lift_u        = low_sum_q & low_mask;
  assign channel_lift_negative = low_sum_q[5'(at_low.lift_e-1'b1)];
  assign channel_lift_write    = at_low.valid && at_low.channel && at_low.last && (at_low.mode == BMODE_ILIFT);

  // ISK centres the canonical residue u mod m_sk: v = u - m_sk when 2u > m_sk
  assign at_out = back_i[S_LAST];

  rp_lane_add #(
      .WIDTH(WIDTH + 2)
  ) u_centre_cmp (
      .a_i    ({2'b00, at_out.prime[WIDTH-1:0]}),
      .b_i    (~{1'b0, result_o, 1'b0}),
      .carry_i(1'b1),
      .sum_o  (sk_difference)
  );

  assign channel_sk_negative = sk_difference[WIDTH+1];
  assign channel_sk_write    = at_out.valid && at_out.channel && at_out.last && (at_out.mode == BMODE_ISK);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Exact shadows of both sums, in wider plain arithmetic, check that neither
  // carry-save register pair loses a carry for the terms it is given.
  localparam int unsigned SHADOW_W = ACC_W + 16;

  logic        [SHADOW_W-1:0] shadow_acc_q    [2];
  logic        [SHADOW_W-1:0] shadow_term_q;
  logic        [SHADOW_W-1:0] shadow_side_q;
  logic        [SHADOW_W-1:0] shadow_next;
  logic signed [   EST_W+7:0] shadow_est_q    [2];
  logic signed [   EST_W+7:0] shadow_est_next;
  logic signed [   EST_W+7:0] shadow_est_top;

  always_ff @(posedge clk_i) begin
    shadow_term_q <= SHADOW_W'(data_q) * SHADOW_W'(constant_q) + SHADOW_W'(extra_q);
    shadow_side_q <= SHADOW_W'(side_data_q) * SHADOW_W'(side_constant_q);
    if (at_acc_back.valid) begin
      shadow_acc_q[at_acc_back.high] <= shadow_next;
    end
    if (estimated) begin
      shadow_est_q[at_acc.high] <= shadow_est_next;
    end
  end

  assign shadow_next = (at_acc_back.first ? shadow_side_q : shadow_acc_q[at_acc_back.high])
      + (shifted ? (shadow_term_q << WIDTH) : shadow_term_q);
  assign shadow_est_next = (at_acc.first ? '0 : shadow_est_q[at_acc.high]) + (EST_W + 8)'($signed(term));
  assign shadow_est_top = shadow_est_next >>> (EST_W - 2);

  lazy_sum_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) at_acc_back.valid |-> (shadow_next >> ACC_W) == '0);

  lazy_sum_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    at_acc_back.valid |-> ACC_W'(shadow_next) == ACC_W'(acc_next_sum + acc_next_carry));

  channel_v_writes_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    channel_lift_write |-> !(channel_sk_write && at_out.buffer == at_low.buffer && at_out.high == at_low.high)
    && !(lift_write && front_i[F_Z].buffer == at_low.buffer && front_i[F_Z].high == at_low.high)
    && !(v_write && at_v_write.buffer == at_low.buffer && at_v_write.high == at_low.high));

  channel_sk_write_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    channel_sk_write |-> !(lift_write && front_i[F_Z].buffer == at_out.buffer && front_i[F_Z].high == at_out.high)
    && !(v_write && at_v_write.buffer == at_out.buffer && at_v_write.high == at_out.high));

  lift_e_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    channel_lift_write |-> (at_low.lift_e >= 6'd16) && (at_low.lift_e <= 6'(LOW_W)));

  // one bit of room is left for the rounding half
  estimate_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    estimated |-> (shadow_est_top == '0) || (shadow_est_top == '1));
`endif

endmodule

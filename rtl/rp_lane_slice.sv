// =============================================================================
// rp_lane_slice.sv : one modular arithmetic lane
// =============================================================================

module rp_lane_slice #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    localparam int unsigned WIDTH = CFG.word_bits
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  rp_pkg::rp_lane_op_e             op_i,
    input  logic                [WIDTH-1:0] a_i,
    input  logic                [WIDTH-1:0] b_i,
    input  logic                [WIDTH-1:0] c_i,
    input  logic                [WIDTH-1:0] d_i,
    // constants of the request that stage N of the array holds
    input  logic                [WIDTH-1:0] q_s2_i,
    input  logic                [WIDTH-1:0] qinv_s2_i,
    input  logic                [WIDTH-1:0] q_s4_i,
    input  logic                [WIDTH-1:0] r2_s6_i,
    input  logic                [WIDTH-1:0] qinv_s8_i,
    input  logic                [WIDTH-1:0] q_s10_i,
    input  logic                [WIDTH-1:0] q_s12_i,
    output logic                [WIDTH-1:0] x_o,
    output logic                [WIDTH-1:0] y_o
);

  import rp_pkg::*;

  // one model shared by every lane, or the simulator build grows with the lane count
  /* verilator no_inline_module */

  // Stage numbers count the registers a request has passed. The two products
  // take six stages each, and the results wait in the last stages, where the
  // word is narrowest, to make up RP_LANE_LAT.
  localparam int unsigned FIRST_STAGE = 1;
  localparam int unsigned PRE_STAGE = 3;
  localparam int unsigned SECOND_STAGE = 7;
  localparam int unsigned POST_STAGE = 13;
  localparam int unsigned SELECT_STAGE = 14;
  localparam int unsigned STAGES = RP_LANE_LAT;

  // two extra bits hold sums below 3q and differences above -2q
  localparam int unsigned EXT = WIDTH + 2;

  typedef logic [EXT-1:0] ext_t;

  function automatic ext_t extend(logic [WIDTH-1:0] value);
    return EXT'(value);
  endfunction

  function automatic logic uses_r2(rp_lane_op_e op);
    return (op == LOP_MUL) || (op == LOP_MAC);
  endfunction

  // ---------------------------------------------------------------------------
  // Operation pipeline
  // ---------------------------------------------------------------------------

  rp_lane_op_e op_q[1:POST_STAGE];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 1; stage <= POST_STAGE; stage++) begin
        op_q[stage] <= LOP_ADD;
      end
    end else begin
      op_q[1] <= op_i;
      for (int unsigned stage = 2; stage <= POST_STAGE; stage++) begin
        op_q[stage] <= op_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 1 to 3: operands wait for the constants
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] a_q[1:PRE_STAGE];
  logic [WIDTH-1:0] b_q[1:PRE_STAGE];
  logic [WIDTH-1:0] c_q[1:PRE_STAGE];
  logic [WIDTH-1:0] d_q[1:PRE_STAGE];
  logic [WIDTH-1:0] q_pre_q;

  always_ff @(posedge clk_i) begin
    a_q[1] <= a_i;
    b_q[1] <= b_i;
    c_q[1] <= c_i;
    d_q[1] <= d_i;
    for (int unsigned stage = 2; stage <= PRE_STAGE; stage++) begin
      a_q[stage] <= a_q[stage-1];
      b_q[stage] <= b_q[stage-1];
      c_q[stage] <= c_q[stage-1];
      d_q[stage] <= d_q[stage-1];
    end
    q_pre_q <= q_s2_i;
  end

  // ---------------------------------------------------------------------------
  // First product a b R^-1 (stages 1 to 6)
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] first_product;

  // The result is taken before its last register, which the select of the
  // second product's operand replaces (stage 6).
  rp_mont #(
      .WIDTH     (WIDTH),
      .OUTPUT_REG(1'b0)
  ) u_first (
      .clk_i (clk_i),
      .x_i   (a_q[FIRST_STAGE]),
      .y_i   (b_q[FIRST_STAGE]),
      .qinv_i(qinv_s2_i),
      .q_i   (q_s4_i),
      .u_o   (first_product)
  );

  // ---------------------------------------------------------------------------
  // Stage 3: sums and differences
  // ---------------------------------------------------------------------------

  // candidates: a + b, a + b - q, a + b + q, a - b, a - b + q
  localparam int unsigned PRE_SUMS = 5;

  ext_t pre_first [PRE_SUMS];
  ext_t pre_second[PRE_SUMS];
  ext_t pre_third [PRE_SUMS];
  logic pre_borrow[PRE_SUMS];
  /* verilator lint_off UNUSEDSIGNAL */  // only the sign and the residue bits are used
  ext_t pre_result[PRE_SUMS];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned index = 0; index < 3; index++) begin
      pre_first[index]  = extend(a_q[PRE_STAGE]);
      pre_second[index] = extend(b_q[PRE_STAGE]);
    end
    for (int unsigned index = 3; index < PRE_SUMS; index++) begin
      pre_first[index]  = extend(a_q[PRE_STAGE]);
      pre_second[index] = ~extend(b_q[PRE_STAGE]);
    end
    pre_third[0]  = '0;
    pre_borrow[0] = 1'b0;
    pre_third[1]  = ~extend(q_pre_q);
    pre_borrow[1] = 1'b1;
    pre_third[2]  = extend(q_pre_q);
    pre_borrow[2] = 1'b0;
    pre_third[3]  = '0;
    pre_borrow[3] = 1'b1;
    pre_third[4]  = extend(q_pre_q);
    pre_borrow[4] = 1'b1;
  end

  for (genvar index = 0; index < PRE_SUMS; index++) begin : g_pre
    rp_lane_add3 #(
        .WIDTH(EXT)
    ) u_add (
        .a_i    (pre_first[index]),
        .b_i    (pre_second[index]),
        .c_i    (pre_third[index]),
        .carry_i(pre_borrow[index]),
        .sum_o  (pre_result[index])
    );
  end

  /* verilator lint_off UNUSEDSIGNAL */
  ext_t             sum_plain;
  ext_t             sum_less_q;
  ext_t             sum_plus_q;
  ext_t             diff_plain;
  ext_t             diff_plus_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WIDTH-1:0] sum_mod;
  logic [WIDTH-1:0] diff_mod;
  logic [WIDTH-1:0] half_mod;

  assign sum_plain   = pre_result[0];
  assign sum_less_q  = pre_result[1];
  assign sum_plus_q  = pre_result[2];
  assign diff_plain  = pre_result[3];
  assign diff_plus_q = pre_result[4];

  always_comb begin
    sum_mod  = sum_less_q[EXT-1] ? sum_plain[WIDTH-1:0] : sum_less_q[WIDTH-1:0];
    diff_mod = diff_plain[EXT-1] ? diff_plus_q[WIDTH-1:0] : diff_plain[WIDTH-1:0];

    // (a + b) / 2: an odd sum takes q in or out first, whichever keeps it in range
    if (!sum_plain[0]) begin
      half_mod = sum_plain[WIDTH:1];
    end else if (sum_less_q[EXT-1]) begin
      half_mod = sum_plus_q[WIDTH:1];
    end else begin
      half_mod = sum_less_q[WIDTH:1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 4 to 13: addend line, stages 4 to 7: second-product operands
  // ---------------------------------------------------------------------------

  // The addend line carries what the post stage combines with the second
  // product: c (MAC), d (FMS), a (CT), or the finished result (ADD, SUB, GS).
  logic [WIDTH-1:0] addend_q[PRE_STAGE+1:POST_STAGE];
  logic [WIDTH-1:0] factor_q[PRE_STAGE+1:SECOND_STAGE-1];
  logic [WIDTH-1:0] twiddle_q[PRE_STAGE+1:SECOND_STAGE];
  logic [WIDTH-1:0] addend_pre;

  always_comb begin
    unique case (op_q[PRE_STAGE])
      LOP_ADD: addend_pre = sum_mod;
      LOP_SUB: addend_pre = diff_mod;
      LOP_GS:  addend_pre = half_mod;
      LOP_MAC: addend_pre = c_q[PRE_STAGE];
      LOP_FMS: addend_pre = d_q[PRE_STAGE];
      LOP_CT:  addend_pre = a_q[PRE_STAGE];
      default: addend_pre = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    addend_q[PRE_STAGE+1]  <= addend_pre;
    factor_q[PRE_STAGE+1]  <= (op_q[PRE_STAGE] == LOP_CT) ? b_q[PRE_STAGE] : diff_mod;
    twiddle_q[PRE_STAGE+1] <= c_q[PRE_STAGE];
    for (int unsigned stage = PRE_STAGE + 2; stage <= POST_STAGE; stage++) begin
      addend_q[stage] <= addend_q[stage-1];
    end
    for (int unsigned stage = PRE_STAGE + 2; stage < SECOND_STAGE; stage++) begin
      factor_q[stage]  <= factor_q[stage-1];
      twiddle_q[stage] <= twiddle_q[stage-1];
    end
    twiddle_q[SECOND_STAGE] <= uses_r2(op_q[SECOND_STAGE-1]) ? r2_s6_i : twiddle_q[SECOND_STAGE-1];
  end

  // ---------------------------------------------------------------------------
  // Second product (stages 7 to 12)
  // ---------------------------------------------------------------------------

  // MUL and MAC take the first product times R^2 mod q, which removes both
  // R^-1 factors. The other products take their own operands.
  logic [WIDTH-1:0] second_x_q;
  logic [WIDTH-1:0] second_product;
  logic             second_from_first_q;

  // decoded a stage early: the select fans out to every operand bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_from_first_q <= 1'b0;
    end else begin
      second_from_first_q <= uses_r2(op_q[SECOND_STAGE-2]);
    end
  end

  always_ff @(posedge clk_i) begin
    second_x_q <= second_from_first_q ? first_product : factor_q[SECOND_STAGE-1];
  end

  rp_mont #(
      .WIDTH(WIDTH)
  ) u_second (
      .clk_i (clk_i),
      .x_i   (second_x_q),
      .y_i   (twiddle_q[SECOND_STAGE]),
      .qinv_i(qinv_s8_i),
      .q_i   (q_s10_i),
      .u_o   (second_product)
  );

  // ---------------------------------------------------------------------------
  // Stage 13: final adds
  // ---------------------------------------------------------------------------

  // The addend of the sum is registered a second time with MUL and GS
  // masked out, so no select stands in front of the adders.
  logic [WIDTH-1:0] q_post_q;
  logic [WIDTH-1:0] base_q;
  logic             x_from_addend_q;

  always_ff @(posedge clk_i) begin
    q_post_q <= q_s12_i;
    base_q   <= (op_q[POST_STAGE-1] inside {LOP_MUL, LOP_GS}) ? '0 : addend_q[POST_STAGE-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_from_addend_q <= 1'b0;
    end else begin
      x_from_addend_q <= op_q[POST_STAGE-1] inside {LOP_ADD, LOP_SUB, LOP_GS};
    end
  end

  // The product is below 2q and the addend below q, so the sum takes up to
  // two subtractions of q and the difference up to two additions.
  // candidates: base + p, base + p - q, base + p - 2q, e - p, e - p + q, e - p + 2q
  localparam int unsigned POST_SUMS = 6;

  rp_lane_op_e             op_post;
  logic        [WIDTH-1:0] addend_post;
  ext_t                    post_first  [POST_SUMS];
  ext_t                    post_second [POST_SUMS];
  ext_t                    post_third  [POST_SUMS];
  logic                    post_borrow [POST_SUMS];
  /* verilator lint_off UNUSEDSIGNAL */  // only the sign and the residue bits are used
  ext_t                    post_result [POST_SUMS];
  /* verilator lint_on UNUSEDSIGNAL */

  assign op_post     = op_q[POST_STAGE];
  assign addend_post = addend_q[POST_STAGE];

  always_comb begin
    for (int unsigned index = 0; index < 3; index++) begin
      post_first[index]    = extend(base_q);
      post_second[index]   = extend(second_product);
      post_first[index+3]  = extend(addend_post);
      post_second[index+3] = ~extend(second_product);
      post_borrow[index+3] = 1'b1;
    end
    post_third[0]  = '0;
    post_borrow[0] = 1'b0;
    post_third[1]  = ~extend(q_post_q);
    post_borrow[1] = 1'b1;
    post_third[2]  = ~(extend(q_post_q) << 1);
    post_borrow[2] = 1'b1;
    post_third[3]  = '0;
    post_third[4]  = extend(q_post_q);
    post_third[5]  = extend(q_post_q) << 1;
  end

  for (genvar index = 0; index < POST_SUMS; index++) begin : g_post
    rp_lane_add3 #(
        .WIDTH(EXT)
    ) u_add (
        .a_i    (post_first[index]),
        .b_i    (post_second[index]),
        .c_i    (post_third[index]),
        .carry_i(post_borrow[index]),
        .sum_o  (post_result[index])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage 14: selection
  // ---------------------------------------------------------------------------

  // The candidates and their signs are registered first, because each sign
  // selects a whole word and the fan-out would not fit behind the adders.
  logic [WIDTH-1:0] sum_q                  [3];
  logic [WIDTH-1:0] diff_q                 [3];
  logic [      2:1] sum_negative_q;
  logic [      1:0] diff_negative_q;
  logic [WIDTH-1:0] addend_select_q;
  logic             x_from_addend_select_q;
  logic             y_from_sum_q;
  logic             y_from_diff_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < 3; index++) begin
      sum_q[index]  <= post_result[index][WIDTH-1:0];
      diff_q[index] <= post_result[index+3][WIDTH-1:0];
    end
    sum_negative_q  <= {post_result[2][EXT-1], post_result[1][EXT-1]};
    diff_negative_q <= {post_result[4][EXT-1], post_result[3][EXT-1]};
    addend_select_q <= addend_post;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_from_addend_select_q <= 1'b0;
      y_from_sum_q           <= 1'b0;
      y_from_diff_q          <= 1'b0;
    end else begin
      x_from_addend_select_q <= x_from_addend_q;
      y_from_sum_q           <= (op_post == LOP_GS);
      y_from_diff_q          <= (op_post == LOP_CT);
    end
  end

  logic [WIDTH-1:0] sum_final;
  logic [WIDTH-1:0] diff_final;
  logic [WIDTH-1:0] x_next;
  logic [WIDTH-1:0] y_next;

  always_comb begin
    if (!sum_negative_q[2]) begin
      sum_final = sum_q[2];
    end else if (!sum_negative_q[1]) begin
      sum_final = sum_q[1];
    end else begin
      sum_final = sum_q[0];
    end

    if (!diff_negative_q[0]) begin
      diff_final = diff_q[0];
    end else if (!diff_negative_q[1]) begin
      diff_final = diff_q[1];
    end else begin
      diff_final = diff_q[2];
    end

    x_next = x_from_addend_select_q ? addend_select_q : sum_final;
    if (y_from_sum_q) begin
      y_next = sum_final;
    end else if (y_from_diff_q) begin
      y_next = diff_final;
    end else begin
      y_next = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 15 and 16: results wait
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] x_q[SELECT_STAGE+1:STAGES];
  logic [WIDTH-1:0] y_q[SELECT_STAGE+1:STAGES];

  always_ff @(posedge clk_i) begin
    x_q[SELECT_STAGE+1] <= x_next;
    y_q[SELECT_STAGE+1] <= y_next;
    for (int unsigned stage = SELECT_STAGE + 2; stage <= STAGES; stage++) begin
      x_q[stage] <= x_q[stage-1];
      y_q[stage] <= y_q[stage-1];
    end
  end

  assign x_o = x_q[STAGES];
  assign y_o = y_q[STAGES];

endmodule

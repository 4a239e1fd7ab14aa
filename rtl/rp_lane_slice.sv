// =============================================================================
// rp_lane_slice.sv : one modular arithmetic lane
// =============================================================================

module rp_lane_slice #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    localparam int unsigned WIDTH = CFG.word_bits
) (
    input  logic                            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rp_pkg::rp_lane_op_e             op_i,
    input  logic                [WIDTH-1:0] a_i,
    input  logic                [WIDTH-1:0] b_i,
    input  logic                [WIDTH-1:0] c_i,
    input  logic                [WIDTH-1:0] d_i,
    // constants of the request that stage N of the array holds
    input  logic                [WIDTH-1:0] q_s2_i,
    input  logic                [WIDTH-1:0] qinv_s2_i,
    input  logic                [WIDTH-1:0] q_s4_i,
    input  logic                [WIDTH-1:0] r2_s5_i,
    input  logic                [WIDTH-1:0] qinv_s7_i,
    input  logic                [WIDTH-1:0] q_s9_i,
    output logic                [WIDTH-1:0] x_o,
    output logic                [WIDTH-1:0] y_o
);

  import rp_pkg::*;

  // one model shared by every lane, or the simulator build grows with the lane count
  /* verilator no_inline_module */

  // Stage numbers count the registers a request has passed. Both products
  // run without their output register: the first feeds the second in stage
  // 6, and the second feeds the final adds in stage 11.
  localparam int unsigned FIRST_STAGE = 1;
  localparam int unsigned PRE_STAGE = 3;
  localparam int unsigned SECOND_STAGE = 6;
  localparam int unsigned OFFSET_STAGE = 10;
  localparam int unsigned POST_STAGE = 11;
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

  rp_lane_op_e [OFFSET_STAGE:1] op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 1; stage <= OFFSET_STAGE; stage++) begin
        op_q[stage] <= LOP_ADD;
      end
    end else begin
      op_q[1] <= op_i;
      for (int unsigned stage = 2; stage <= OFFSET_STAGE; stage++) begin
        op_q[stage] <= op_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 1 to 3: operands wait for the constants
  // ---------------------------------------------------------------------------

  // The stage lines are packed arrays, which a simulator shifts as one word;
  // unpacked ones went through a per-element commit queue every cycle.
  logic [PRE_STAGE:1][WIDTH-1:0] a_q;
  logic [PRE_STAGE:1][WIDTH-1:0] b_q;
  logic [PRE_STAGE:1][WIDTH-1:0] c_q;
  logic [PRE_STAGE:1][WIDTH-1:0] d_q;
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
  // Stages 4 to 11: addend line, stages 4 to 6: second-product operands
  // ---------------------------------------------------------------------------

  // The addend line carries what the final adds combine with the second
  // product: c (MAC), d (FMS), a (CT), or the finished result (ADD, SUB, GS).
  logic [  POST_STAGE:PRE_STAGE+1][WIDTH-1:0] addend_q;
  logic [SECOND_STAGE:PRE_STAGE+1][WIDTH-1:0] factor_q;
  logic [SECOND_STAGE:PRE_STAGE+1][WIDTH-1:0] twiddle_q;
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
    for (int unsigned stage = PRE_STAGE + 2; stage <= SECOND_STAGE; stage++) begin
      factor_q[stage] <= factor_q[stage-1];
    end
    for (int unsigned stage = PRE_STAGE + 2; stage < SECOND_STAGE; stage++) begin
      twiddle_q[stage] <= twiddle_q[stage-1];
    end
    twiddle_q[SECOND_STAGE] <= uses_r2(op_q[SECOND_STAGE-1]) ? r2_s5_i : twiddle_q[SECOND_STAGE-1];
  end

  // ---------------------------------------------------------------------------
  // Second product (stages 6 to 11)
  // ---------------------------------------------------------------------------

  // MUL and MAC take the first product times R^2 mod q, which removes both
  // R^-1 factors. The other products take their own operands.
  logic [WIDTH-1:0] second_x;
  logic [WIDTH-1:0] second_product;
  logic             second_from_first_q;

  // decoded a stage early: the select fans out to every operand bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_from_first_q <= 1'b0;
    end else begin
      second_from_first_q <= uses_r2(op_q[SECOND_STAGE-1]);
    end
  end

  // The first product enters the partial products in the stage of its own
  // final add. The operand select between them is the only gate added there.
  assign second_x = second_from_first_q ? first_product : factor_q[SECOND_STAGE];

  rp_mont #(
      .WIDTH     (WIDTH),
      .OUTPUT_REG(1'b0)
  ) u_second (
      .clk_i (clk_i),
      .x_i   (second_x),
      .y_i   (twiddle_q[SECOND_STAGE]),
      .qinv_i(qinv_s7_i),
      .q_i   (q_s9_i),
      .u_o   (second_product)
  );

  // ---------------------------------------------------------------------------
  // Stage 10: offsets of the final adds
  // ---------------------------------------------------------------------------

  // The product is below 2q and the addend below q, so the sum takes up to
  // two subtractions of q and the difference up to two additions. Both are
  // folded into the addend here, a stage before the product arrives, so each
  // final add has two inputs.
  // offsets: base, base - q, base - 2q, e, e + q, e + 2q, for the addend e and a base of e or 0
  localparam int unsigned OFFSETS = 6;

  logic [WIDTH-1:0] q_post_q;
  logic             base_used_q;
  ext_t             base;
  ext_t             offset_first [OFFSETS];
  ext_t             offset_second[OFFSETS];
  logic             offset_carry [OFFSETS];
  ext_t             offset       [OFFSETS];
  ext_t [OFFSETS-1:0] offset_q;

  always_ff @(posedge clk_i) begin
    q_post_q <= q_s9_i;
  end

  // MUL and GS add the product to nothing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_used_q <= 1'b0;
    end else begin
      base_used_q <= !(op_q[OFFSET_STAGE-1] inside {LOP_MUL, LOP_GS});
    end
  end

  always_comb begin
    base = base_used_q ? extend(addend_q[OFFSET_STAGE]) : '0;
    for (int unsigned index = 0; index < 3; index++) begin
      offset_first[index]   = base;
      offset_first[index+3] = extend(addend_q[OFFSET_STAGE]);
    end
    offset_second[0] = '0;
    offset_carry[0]  = 1'b0;
    offset_second[1] = ~extend(q_post_q);
    offset_carry[1]  = 1'b1;
    offset_second[2] = ~(extend(q_post_q) << 1);
    offset_carry[2]  = 1'b1;
    offset_second[3] = '0;
    offset_carry[3]  = 1'b0;
    offset_second[4] = extend(q_post_q);
    offset_carry[4]  = 1'b0;
    offset_second[5] = extend(q_post_q) << 1;
    offset_carry[5]  = 1'b0;
  end

  for (genvar index = 0; index < OFFSETS; index++) begin : g_offset
    rp_lane_add #(
        .WIDTH(EXT)
    ) u_add (
        .a_i    (offset_first[index]),
        .b_i    (offset_second[index]),
        .carry_i(offset_carry[index]),
        .sum_o  (offset[index])
    );
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < OFFSETS; index++) begin
      offset_q[index] <= offset[index];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 11: final adds and selection
  // ---------------------------------------------------------------------------

  // candidates: base + p, base + p - q, base + p - 2q, e - p, e - p + q, e - p + 2q
  localparam int unsigned POST_SUMS = 6;

  logic x_from_addend_q;
  logic y_from_sum_q;
  logic y_from_diff_q;
  ext_t post_first [POST_SUMS];
  logic post_carry [POST_SUMS];
  /* verilator lint_off UNUSEDSIGNAL */  // only the sign and the residue bits are used
  ext_t post_result[POST_SUMS];
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_from_addend_q <= 1'b0;
      y_from_sum_q    <= 1'b0;
      y_from_diff_q   <= 1'b0;
    end else begin
      x_from_addend_q <= op_q[OFFSET_STAGE] inside {LOP_ADD, LOP_SUB, LOP_GS};
      y_from_sum_q    <= (op_q[OFFSET_STAGE] == LOP_GS);
      y_from_diff_q   <= (op_q[OFFSET_STAGE] == LOP_CT);
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < 3; index++) begin
      post_first[index]   = extend(second_product);
      post_carry[index]   = 1'b0;
      post_first[index+3] = ~extend(second_product);
      post_carry[index+3] = 1'b1;
    end
  end

  for (genvar index = 0; index < POST_SUMS; index++) begin : g_post
    rp_lane_add #(
        .WIDTH(EXT)
    ) u_add (
        .a_i    (post_first[index]),
        .b_i    (offset_q[index]),
        .carry_i(post_carry[index]),
        .sum_o  (post_result[index])
    );
  end

  logic [WIDTH-1:0] sum_final;
  logic [WIDTH-1:0] diff_final;
  logic [WIDTH-1:0] x_next;
  logic [WIDTH-1:0] y_next;

  always_comb begin
    if (!post_result[2][EXT-1]) begin
      sum_final = post_result[2][WIDTH-1:0];
    end else if (!post_result[1][EXT-1]) begin
      sum_final = post_result[1][WIDTH-1:0];
    end else begin
      sum_final = post_result[0][WIDTH-1:0];
    end

    if (!post_result[3][EXT-1]) begin
      diff_final = post_result[3][WIDTH-1:0];
    end else if (!post_result[4][EXT-1]) begin
      diff_final = post_result[4][WIDTH-1:0];
    end else begin
      diff_final = post_result[5][WIDTH-1:0];
    end

    x_next = x_from_addend_q ? addend_q[POST_STAGE] : sum_final;
    if (y_from_sum_q) begin
      y_next = sum_final;
    end else if (y_from_diff_q) begin
      y_next = diff_final;
    end else begin
      y_next = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] x_q;
  logic [WIDTH-1:0] y_q;

  always_ff @(posedge clk_i) begin
    x_q <= x_next;
    y_q <= y_next;
  end

  assign x_o = x_q;
  assign y_o = y_q;

  if (STAGES != POST_STAGE + 1) begin : g_stage_check
    $error("rp_lane_slice: RP_LANE_LAT differs from the stages of the lane");
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The slice carries no valid bit, so every cycle is checked once the
  // pipeline has filled after reset. Values still unknown are left out.
  logic [$clog2(STAGES+1)-1:0] filled_q;
  logic                        filled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else if (32'(filled_q) != STAGES) begin
      filled_q <= filled_q + 1'b1;
    end
  end

  assign filled = (32'(filled_q) == STAGES);

  /* verilator lint_off TICKCOUNT */  // checks of the full depth
  operation_passes_through :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    filled && !$isunknown($past(op_i, OFFSET_STAGE))
        |-> (op_q[OFFSET_STAGE] == $past(op_i, OFFSET_STAGE)));

  second_operand_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    filled && !$isunknown($past(op_i, SECOND_STAGE))
        |-> (second_from_first_q == uses_r2($past(op_i, SECOND_STAGE))));

  base_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    filled && !$isunknown($past(op_i, OFFSET_STAGE))
        |-> (base_used_q == !($past(op_i, OFFSET_STAGE) inside {LOP_MUL, LOP_GS})));

  result_selects :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    filled && !$isunknown($past(op_i, POST_STAGE))
        |-> (x_from_addend_q == ($past(op_i, POST_STAGE) inside {LOP_ADD, LOP_SUB, LOP_GS}))
        && (y_from_sum_q == ($past(op_i, POST_STAGE) == LOP_GS))
        && (y_from_diff_q == ($past(op_i, POST_STAGE) == LOP_CT)));

  addend_passes_through :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    filled && !$isunknown($past(addend_pre, POST_STAGE - PRE_STAGE))
        |-> (addend_q[POST_STAGE] == $past(addend_pre, POST_STAGE - PRE_STAGE)));
  /* verilator lint_on TICKCOUNT */
`endif

endmodule

// =============================================================================
// rp_mont.sv : pipelined Montgomery multiplier from 16x16 products
// =============================================================================

module rp_mont #(
    parameter int unsigned WIDTH = 64,
    // 0: u_o comes straight from the final adder, one cycle earlier
    parameter bit OUTPUT_REG = 1'b1
) (
    input  logic             clk_i,
    input  logic [WIDTH-1:0] x_i,
    input  logic [WIDTH-1:0] y_i,
    input  logic [WIDTH-1:0] qinv_i,  // -q^-1 mod 2^WIDTH, one cycle after x_i
    input  logic [WIDTH-1:0] q_i,     // three cycles after x_i
    output logic [WIDTH-1:0] u_o      // x y 2^-WIDTH mod q in [0, 2q), six cycles after x_i
);

  // The constants trail the operands so that a block of lanes can share one
  // pipeline of them. u_o is exact for x y < q 2^WIDTH and 2q < 2^WIDTH.
  // Every carry-save tree and every carry-propagate add has a stage of its own.

  localparam int unsigned DIGIT = 16;
  localparam int unsigned DIGITS = WIDTH / DIGIT;
  localparam int unsigned PRODUCT = 2 * WIDTH;
  localparam int unsigned BLOCK_ROWS = 2 * DIGITS;
  localparam int unsigned SUM_ROWS = BLOCK_ROWS + 1;

  typedef logic [DIGITS-1:0][DIGITS-1:0][2*DIGIT-1:0] blocks_t;

  // ---------------------------------------------------------------------------
  // Placement of the 16x16 products
  // ---------------------------------------------------------------------------

  // Block (i, j) sits at digit i + j. Blocks of equal weight go to different
  // rows, and odd and even weights use separate rows, so no two blocks of one
  // row overlap.
  function automatic int unsigned row_of(int unsigned i, int unsigned j);
    int unsigned weight = i + j;
    int unsigned first = (weight >= DIGITS) ? weight - DIGITS + 1 : 0;
    return 2 * (i - first) + weight % 2;
  endfunction

  function automatic logic [BLOCK_ROWS-1:0][PRODUCT-1:0] full_rows(blocks_t products);
    logic [BLOCK_ROWS-1:0][PRODUCT-1:0] rows = '0;
    for (int unsigned i = 0; i < DIGITS; i++) begin
      for (int unsigned j = 0; j < DIGITS; j++) begin
        rows[row_of(i, j)][DIGIT*(i+j)+:2*DIGIT] = products[i][j];
      end
    end
    return rows;
  endfunction

  // low WIDTH bits only, from the blocks below weight DIGITS
  function automatic logic [BLOCK_ROWS-1:0][WIDTH-1:0] low_rows(blocks_t products);
    logic [BLOCK_ROWS-1:0][PRODUCT-1:0] rows = '0;
    logic [BLOCK_ROWS-1:0][  WIDTH-1:0] low;
    for (int unsigned i = 0; i < DIGITS; i++) begin
      for (int unsigned j = 0; j < DIGITS; j++) begin
        if (i + j < DIGITS) begin
          rows[row_of(i, j)][DIGIT*(i+j)+:2*DIGIT] = products[i][j];
        end
      end
    end
    for (int unsigned row = 0; row < BLOCK_ROWS; row++) begin
      low[row] = rows[row][WIDTH-1:0];
    end
    return low;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 0: x y in carry-save form
  // ---------------------------------------------------------------------------

  blocks_t xy_products;

  for (genvar i = 0; i < DIGITS; i++) begin : g_xy_row
    for (genvar j = 0; j < DIGITS; j++) begin : g_xy_col
      rp_lane_mul16 u_block (
          .x_i      (x_i[DIGIT*i+:DIGIT]),
          .y_i      (y_i[DIGIT*j+:DIGIT]),
          .product_o(xy_products[i][j])
      );
    end
  end

  logic [PRODUCT-1:0] xy_sum;
  logic [PRODUCT-1:0] xy_carry;
  logic [PRODUCT-1:0] xy_sum_q;
  logic [PRODUCT-1:0] xy_carry_q;

  rp_lane_csa #(
      .ROWS (BLOCK_ROWS),
      .WIDTH(PRODUCT)
  ) u_xy_tree (
      .rows_i (full_rows(xy_products)),
      .sum_o  (xy_sum),
      .carry_o(xy_carry)
  );

  always_ff @(posedge clk_i) begin
    xy_sum_q   <= xy_sum;
    xy_carry_q <= xy_carry;
  end

  // ---------------------------------------------------------------------------
  // Stage 1: low half T_lo resolved
  // ---------------------------------------------------------------------------

  logic [WIDTH:0] t_low_sum;

  rp_lane_add #(
      .WIDTH(WIDTH + 1)
  ) u_t_low_add (
      .a_i    ({1'b0, xy_sum_q[WIDTH-1:0]}),
      .b_i    ({1'b0, xy_carry_q[WIDTH-1:0]}),
      .carry_i(1'b0),
      .sum_o  (t_low_sum)
  );

  // T = t_low + (t_high_sum + t_high_carry + t_low_carry) 2^WIDTH
  typedef struct packed {
    logic [WIDTH-1:0] t_low;
    logic [WIDTH-1:0] t_high_sum;
    logic [WIDTH-1:0] t_high_carry;
    logic             t_low_carry;
  } product_t;

  product_t             t_s2_q;
  logic     [WIDTH-1:0] qinv_q;

  always_ff @(posedge clk_i) begin
    t_s2_q.t_low        <= t_low_sum[WIDTH-1:0];
    t_s2_q.t_low_carry  <= t_low_sum[WIDTH];
    t_s2_q.t_high_sum   <= xy_sum_q[PRODUCT-1:WIDTH];
    t_s2_q.t_high_carry <= xy_carry_q[PRODUCT-1:WIDTH];
    qinv_q              <= qinv_i;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: T_lo qinv mod 2^WIDTH in carry-save form
  // ---------------------------------------------------------------------------

  blocks_t m_products;

  for (genvar i = 0; i < DIGITS; i++) begin : g_m_row
    for (genvar j = 0; j < DIGITS; j++) begin : g_m_col
      if (i + j < DIGITS) begin : g_block
        rp_lane_mul16 u_block (
            .x_i      (t_s2_q.t_low[DIGIT*i+:DIGIT]),
            .y_i      (qinv_q[DIGIT*j+:DIGIT]),
            .product_o(m_products[i][j])
        );
      end else begin : g_none
        assign m_products[i][j] = '0;
      end
    end
  end

  logic     [WIDTH-1:0] m_sum;
  logic     [WIDTH-1:0] m_carry;
  logic     [WIDTH-1:0] m_sum_q;
  logic     [WIDTH-1:0] m_carry_q;
  product_t             t_s3_q;

  rp_lane_csa #(
      .ROWS (BLOCK_ROWS),
      .WIDTH(WIDTH)
  ) u_m_tree (
      .rows_i (low_rows(m_products)),
      .sum_o  (m_sum),
      .carry_o(m_carry)
  );

  always_ff @(posedge clk_i) begin
    m_sum_q   <= m_sum;
    m_carry_q <= m_carry;
    t_s3_q    <= t_s2_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: m resolved
  // ---------------------------------------------------------------------------

  logic [  WIDTH-1:0] m_value;
  logic [  WIDTH-1:0] m_q;
  // The lanes share q, so synthesis would merge their copies into one
  // register that drives every lane. Each multiplier keeps its own.
  (* keep *) logic [  WIDTH-1:0] q_q;
  logic [  WIDTH-1:0] t_high;
  logic [PRODUCT-1:0] t_s4_q;

  rp_lane_add #(
      .WIDTH(WIDTH)
  ) u_m_add (
      .a_i    (m_sum_q),
      .b_i    (m_carry_q),
      .carry_i(1'b0),
      .sum_o  (m_value)
  );

  // T is resolved here beside m, so the sum of the next stage takes one row
  // of it and needs one level of compressors less.
  rp_lane_add #(
      .WIDTH(WIDTH)
  ) u_t_high_add (
      .a_i    (t_s3_q.t_high_sum),
      .b_i    (t_s3_q.t_high_carry),
      .carry_i(t_s3_q.t_low_carry),
      .sum_o  (t_high)
  );

  always_ff @(posedge clk_i) begin
    m_q    <= m_value;
    t_s4_q <= {t_high, t_s3_q.t_low};
    q_q    <= q_i;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: T + m q in carry-save form
  // ---------------------------------------------------------------------------

  blocks_t mq_products;

  for (genvar i = 0; i < DIGITS; i++) begin : g_mq_row
    for (genvar j = 0; j < DIGITS; j++) begin : g_mq_col
      rp_lane_mul16 u_block (
          .x_i      (m_q[DIGIT*i+:DIGIT]),
          .y_i      (q_q[DIGIT*j+:DIGIT]),
          .product_o(mq_products[i][j])
      );
    end
  end

  logic [SUM_ROWS-1:0][PRODUCT-1:0] sum_rows;
  logic [ PRODUCT-1:0]              total_sum;
  /* verilator lint_off UNUSEDSIGNAL */  // its low half is implied by the other row
  logic [ PRODUCT-1:0]              total_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   WIDTH-1:0]              total_sum_high_q;
  logic [   WIDTH-1:0]              total_carry_high_q;
  logic [   WIDTH-1:0]              total_sum_low_q;

  always_comb begin
    sum_rows[BLOCK_ROWS-1:0] = full_rows(mq_products);
    sum_rows[BLOCK_ROWS]     = t_s4_q;
  end

  rp_lane_csa #(
      .ROWS (SUM_ROWS),
      .WIDTH(PRODUCT)
  ) u_sum_tree (
      .rows_i (sum_rows),
      .sum_o  (total_sum),
      .carry_o(total_carry)
  );

  // The low halves of the two rows add up to 0 or 2^WIDTH, because T + m q is
  // a multiple of 2^WIDTH. The carry into the high half is therefore set
  // exactly when the low half of the sum row is non-zero. That test waits
  // for the next stage, which has room in front of its adder.
  always_ff @(posedge clk_i) begin
    total_sum_high_q   <= total_sum[PRODUCT-1:WIDTH];
    total_carry_high_q <= total_carry[PRODUCT-1:WIDTH];
    total_sum_low_q    <= total_sum[WIDTH-1:0];
  end

  // ---------------------------------------------------------------------------
  // Stage 5: final add of the high half
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] high_sum;

  rp_lane_add #(
      .WIDTH(WIDTH)
  ) u_high_add (
      .a_i    (total_sum_high_q),
      .b_i    (total_carry_high_q),
      .carry_i(|total_sum_low_q),
      .sum_o  (high_sum)
  );

  if (OUTPUT_REG) begin : g_output_reg
    always_ff @(posedge clk_i) begin
      u_o <= high_sum;
    end
  end else begin : g_output_comb
    assign u_o = high_sum;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The check holds only for a matching pair of constants. The constants of a
  // set that was never loaded are unrelated values from the start state.
  logic [WIDTH-1:0] qinv_s3_q;
  logic [WIDTH-1:0] qinv_s4_q;
  logic             pair_matches;

  always_ff @(posedge clk_i) begin
    qinv_s3_q <= qinv_q;
    qinv_s4_q <= qinv_s3_q;
  end

  assign pair_matches = ((q_q * qinv_s4_q) + 1'b1) == '0;

  // m is chosen so that T + m q has a zero low half
  low_half_cancels :
  assert property (@(posedge clk_i) pair_matches && !$isunknown(
      {total_sum[WIDTH-1:0], total_carry[WIDTH-1:0]}
  ) |-> ((total_sum[WIDTH-1:0] + total_carry[WIDTH-1:0]) == '0));
`endif

endmodule

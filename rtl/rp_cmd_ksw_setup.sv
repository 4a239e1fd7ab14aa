// =============================================================================
// rp_cmd_ksw_setup.sv : key record read, record checks and program values
// =============================================================================

module rp_cmd_ksw_setup
  import rp_pkg::*;
  import rp_cmd_pkg::*;
#(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            start_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the emission takes the walker fields
    input  rp_cmd_job_t     job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rp_mrd_req_t     rec_rd_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // one beat: last is implied
    input  rp_mrd_rsp_t     rec_rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            busy_o,
    output logic            ready_o,
    output logic            fail_o,
    output rp_err_code_e    fail_code_o,
    output rp_invalid_e     fail_detail_o,
    output rp_cmd_ksw_par_t par_o
);

  localparam int unsigned LW = RP_CMD_LEVEL_W;
  localparam int unsigned PW = 16;  // products
  localparam int unsigned PRODUCTS = 5;
  localparam int unsigned LOG_WORD = rp_clog2(CFG.word_bits / 8);
  localparam int unsigned PREP_CYCLES = 12;

  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_REQUEST,
    SETUP_DATA,
    SETUP_COUNT,
    SETUP_MULTIPLY,
    SETUP_EVENTS,  // decomposed key: 2 d times the active positions
    SETUP_CHECK,
    SETUP_PREPARE
  } setup_e;

  // products of the multiply step
  localparam int unsigned PROD_S = 0;  // alpha' (L + k - alpha'), the digit stride
  localparam int unsigned PROD_FULL = 1;  // alpha (l + k - alpha)
  localparam int unsigned PROD_LAST = 2;  // size (l + k - size) of the last digit
  localparam int unsigned PROD_RAISED = 3;  // g (l + k); hrot: g' (l + k)
  localparam int unsigned PROD_EVENTS = 4;  // d (l + k); decomposed key: 2 d (kp + kq) r'

  // Products of a decomposed key, all by r', which multiplier_q[PROD_S] then holds.
  // The digit products above take r' in place of T, and PROD_RAISED gives g r'.
  localparam int unsigned KLSS_P = 0;  // kp r'
  localparam int unsigned KLSS_Q = 1;  // kq r'
  localparam int unsigned KLSS_KEY = 2;  // ceil(L / beta) r'
  localparam int unsigned KLSS_BLOCK = 3;  // beta r'
  localparam int unsigned KLSS_LAST_P = 4;  // r' times the primes of the last P group
  localparam int unsigned KLSS_LAST_Q = 5;  // r' times the primes of the last Q group
  localparam int unsigned KLSS_PRODUCTS = 6;

  setup_e                                 state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the fields of the set-up
  rp_cmd_job_t                            job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [        63:0]         word0_q;
  logic            [       255:0]         seed_q;
  logic            [        63:0]         table_q;
  logic            [      LW-1:0]         dnum_q;
  logic            [      LW-1:0]         alpha_q;
  logic            [      LW-1:0]         key_level_q;
  logic            [         8:0]         sum_q;  // alpha, 2 alpha, ...
  logic            [      LW-1:0]         count_q;
  logic            [      LW-1:0]         digits_q;
  logic                                   digits_found_q;
  logic                                   dnum_done_q;
  logic            [      LW-1:0]         dnum_found_q;
  logic            [      LW-1:0]         last_first_q;
  logic            [      LW-1:0]         limbs_q;
  logic            [PRODUCTS-1:0][   7:0] multiplier_q;
  logic            [PRODUCTS-1:0][PW-1:0] factor_q;
  logic            [PRODUCTS-1:0][PW-1:0] product_q;
  logic            [         3:0]         cycle_q;
  rp_cmd_ksw_par_t                        par_q;

  // decomposed key: record fields and key groups
  logic            [      LW-1:0]         beta_q;
  logic            [      LW-1:0]         tprimes_q;
  logic            [        63:0]         group_table_q;
  logic            [      LW-1:0]         last_size_q;
  logic            [         8:0]         beta_sum_q;  // beta, 2 beta, ...
  logic            [      LW-1:0]         beta_count_q;
  logic                                   p_found_q;
  logic                                   q_found_q;
  logic                                   key_found_q;
  logic            [      LW-1:0]         p_groups_q;
  logic            [      LW-1:0]         q_groups_q;
  logic            [      LW-1:0]         key_groups_q;
  logic            [      LW-1:0]         last_p_q;
  logic            [      LW-1:0]         last_q_q;
  logic [KLSS_PRODUCTS-1:0][PW-1:0]       klss_factor_q;
  logic [KLSS_PRODUCTS-1:0][PW-1:0]       klss_product_q;

  // ---------------------------------------------------------------------------
  // Record read
  // ---------------------------------------------------------------------------

  logic                                   record_beat;
  logic                                   record_error;

  always_comb begin
    rec_rd_req_o            = '0;
    rec_rd_req_o.valid      = (state_q == SETUP_REQUEST);
    rec_rd_req_o.addr       = job_q.addr;
    rec_rd_req_o.beats      = 5'd1;
    rec_rd_req_o.data_ready = 1'b1;
  end

  assign record_beat  = (state_q == SETUP_DATA) && rec_rd_rsp_i.data_valid;
  assign record_error = record_beat && rec_rd_rsp_i.err;

  // ---------------------------------------------------------------------------
  // Digit and key-group counts by accumulation
  // ---------------------------------------------------------------------------

  // Key groups of a decomposed key, counted beside the digits: kp = ceil(k /
  // beta), kq = ceil(l / beta) and ceil(L / beta), with the primes of the
  // last P and the last Q group.
  logic          klss;
  logic          kind_bad;
  logic          beta_bad;
  logic          reach_p;
  logic          reach_q;
  logic          reach_key_groups;
  logic          groups_done;
  logic [LW-1:0] beta_before;  // primes of the groups before this count
  logic [LW-1:0] p_groups_now;
  logic [LW-1:0] q_groups_now;
  logic [LW-1:0] key_groups_now;
  logic [LW-1:0] last_p_now;
  logic [LW-1:0] last_q_now;

  assign klss             = job_q.tprimes != '0;
  assign kind_bad         = (tprimes_q != job_q.tprimes) || ((beta_q != '0) != klss);
  assign beta_bad         = klss && (beta_q > key_level_q) && (beta_q > job_q.p_count);
  assign reach_p          = beta_sum_q >= 9'(job_q.p_count);
  assign reach_q          = beta_sum_q >= 9'(job_q.level);
  assign reach_key_groups = beta_sum_q >= 9'(key_level_q);
  assign groups_done      = !klss || ((p_found_q || reach_p) && (q_found_q || reach_q) &&
                                      (key_found_q || reach_key_groups));
  assign beta_before      = LW'(beta_sum_q - 9'(beta_q));
  assign p_groups_now     = p_found_q ? p_groups_q : beta_count_q;
  assign q_groups_now     = q_found_q ? q_groups_q : beta_count_q;
  assign key_groups_now   = key_found_q ? key_groups_q : beta_count_q;
  assign last_p_now       = p_found_q ? last_p_q : job_q.p_count - beta_before;
  assign last_q_now       = q_found_q ? last_q_q : job_q.level - beta_before;

  // d = ceil(l / alpha) and ceil(L / alpha), at most one step per Q prime
  logic          reach_level;
  logic          reach_key;
  logic          digits_done;
  logic          count_done;
  logic          malformed;
  logic [LW-1:0] digits_now;

  assign reach_level = sum_q >= 9'(job_q.level);
  assign reach_key = sum_q >= 9'(key_level_q);
  assign digits_done = (dnum_done_q || reach_key) && (digits_found_q || reach_level);
  assign count_done  = (state_q == SETUP_COUNT) && digits_done && groups_done;
  assign digits_now = digits_found_q ? digits_q : count_q;
  assign malformed = (alpha_q == '0) || (key_level_q == '0) || (key_level_q > job_q.q_count);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic        check_failed;
  rp_invalid_e check_detail;
  logic [PW-1:0] key_positions;  // K'

  assign key_positions = klss_product_q[KLSS_KEY] + klss_product_q[KLSS_P];

  // A decomposed key takes every digit into one group and into the window.
  always_comb begin
    logic [LW-1:0] window_need;
    logic          window_short;
    window_need  = (job_q.group < digits_q) ? job_q.group : digits_q;
    window_short = klss ? (job_q.group < digits_q || job_q.window < digits_q) : job_q.window < window_need;
    check_failed = 1'b1;
    check_detail = INV_DNUM;
    if (malformed || kind_bad || beta_bad || dnum_found_q != dnum_q || dnum_q != job_q.dnum ||
        (job_q.hrot && alpha_q != job_q.raised_alpha) || (klss && key_positions > PW'(127))) begin
      check_detail = INV_DNUM;
    end else if (job_q.level > key_level_q) begin
      check_detail = INV_LEVEL;
    end else if (!job_q.hoist && window_short) begin
      check_detail = INV_WINDOW;
    end else begin
      check_failed = 1'b0;
      check_detail = INV_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SETUP_IDLE;
      cycle_q <= '0;
    end else begin
      unique case (state_q)
        SETUP_IDLE: begin
          if (start_i) state_q <= SETUP_REQUEST;
        end
        SETUP_REQUEST: begin
          if (rec_rd_rsp_i.ready) state_q <= SETUP_DATA;
        end
        SETUP_DATA: begin
          if (record_error) begin
            state_q <= SETUP_IDLE;
          end else if (record_beat) begin
            state_q <= SETUP_COUNT;
          end
        end
        SETUP_COUNT: begin
          if (malformed || kind_bad || beta_bad) begin
            state_q <= SETUP_CHECK;
          end else if (count_done) begin
            state_q <= SETUP_MULTIPLY;
            cycle_q <= '0;
          end
        end
        SETUP_MULTIPLY: begin
          cycle_q <= (cycle_q == 4'd7) ? '0 : cycle_q + 4'd1;
          if (cycle_q == 4'd7) state_q <= klss ? SETUP_EVENTS : SETUP_CHECK;
        end
        SETUP_EVENTS: begin
          cycle_q <= cycle_q + 4'd1;
          if (cycle_q == 4'd7) state_q <= SETUP_CHECK;
        end
        SETUP_CHECK: begin
          state_q <= check_failed ? SETUP_IDLE : SETUP_PREPARE;
          cycle_q <= '0;
        end
        SETUP_PREPARE: begin
          cycle_q <= cycle_q + 4'd1;
          if (32'(cycle_q) == PREP_CYCLES - 1) state_q <= SETUP_IDLE;
        end
        default: state_q <= SETUP_IDLE;
      endcase
    end
  end

  logic [     PRODUCTS-1:0][PW-1:0] product_next;
  logic [KLSS_PRODUCTS-1:0][PW-1:0] klss_next;

  always_comb begin
    for (int product = 0; product < PRODUCTS; product++) begin
      product_next[product] = product_q[product] + (multiplier_q[product][0] ? factor_q[product] : '0);
    end
    for (int product = 0; product < KLSS_PRODUCTS; product++) begin
      klss_next[product] = klss_product_q[product] +
                           (multiplier_q[PROD_S][0] ? klss_factor_q[product] : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Record fields, count and products
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      job_q   <= job_i;
      limbs_q <= job_i.level + job_i.p_count;
    end

    if (record_beat) begin
      word0_q        <= {rec_rd_rsp_i.data[63:6], 6'b0};
      seed_q         <= rec_rd_rsp_i.data[319:64];
      dnum_q         <= rec_rd_rsp_i.data[327:320];
      alpha_q        <= rec_rd_rsp_i.data[335:328];
      key_level_q    <= rec_rd_rsp_i.data[343:336];
      table_q        <= {rec_rd_rsp_i.data[447:390], 6'b0};
      beta_q         <= rec_rd_rsp_i.data[351:344];
      tprimes_q      <= rec_rd_rsp_i.data[359:352];
      group_table_q  <= {rec_rd_rsp_i.data[511:454], 6'b0};
      sum_q          <= {1'b0, rec_rd_rsp_i.data[335:328]};
      count_q        <= LW'(1);
      digits_found_q <= 1'b0;
      dnum_done_q    <= 1'b0;
      dnum_found_q   <= '0;
      beta_sum_q     <= {1'b0, rec_rd_rsp_i.data[351:344]};
      beta_count_q   <= LW'(1);
      p_found_q      <= 1'b0;
      q_found_q      <= 1'b0;
      key_found_q    <= 1'b0;
    end else if (state_q == SETUP_COUNT && !malformed) begin
      if (!digits_found_q && reach_level) begin
        digits_q       <= count_q;
        digits_found_q <= 1'b1;
        last_first_q   <= LW'(sum_q - 9'(alpha_q));
      end
      if (!dnum_done_q && reach_key) begin
        dnum_found_q <= count_q;
        dnum_done_q  <= 1'b1;
      end
      if (!digits_done) begin
        sum_q   <= sum_q + 9'(alpha_q);
        count_q <= count_q + LW'(1);
      end
      if (klss && !kind_bad && !beta_bad) begin
        if (!p_found_q && reach_p) begin
          p_groups_q <= beta_count_q;
          last_p_q   <= last_p_now;
          p_found_q  <= 1'b1;
        end
        if (!q_found_q && reach_q) begin
          q_groups_q <= beta_count_q;
          last_q_q   <= last_q_now;
          q_found_q  <= 1'b1;
        end
        if (!key_found_q && reach_key_groups) begin
          key_groups_q <= beta_count_q;
          key_found_q  <= 1'b1;
        end
        if (!groups_done) begin
          beta_sum_q   <= beta_sum_q + 9'(beta_q);
          beta_count_q <= beta_count_q + LW'(1);
        end
      end
    end

    // One multiplier bit per cycle, all products at once. A decomposed key
    // multiplies by r' throughout and then forms the events from kp r' + kq r'.
    if (count_done) begin
      logic [LW-1:0] alpha_key;
      logic [LW-1:0] last_size;
      alpha_key = (alpha_q < key_level_q) ? alpha_q : key_level_q;
      last_size = job_q.level - ((!digits_found_q && reach_level) ? LW'(sum_q - 9'(alpha_q)) :
                                                                   last_first_q);
      last_size_q               <= last_size;
      product_q                 <= '0;
      klss_product_q            <= '0;
      if (!klss) begin
        multiplier_q[PROD_S]      <= alpha_key;
        factor_q[PROD_S]          <= PW'(key_level_q) + PW'(job_q.p_count) - PW'(alpha_key);
        multiplier_q[PROD_FULL]   <= alpha_q;
        factor_q[PROD_FULL]       <= PW'(limbs_q - alpha_q);
        multiplier_q[PROD_LAST]   <= last_size;
        factor_q[PROD_LAST]       <= PW'(limbs_q - last_size);
        multiplier_q[PROD_RAISED] <= (job_q.hrot && digits_now < job_q.group) ? digits_now : job_q.group;
        factor_q[PROD_RAISED]     <= PW'(limbs_q);
        multiplier_q[PROD_EVENTS] <= digits_now;
        factor_q[PROD_EVENTS]     <= PW'(limbs_q);
        klss_factor_q             <= '0;
      end else begin
        for (int product = 0; product < PRODUCTS; product++) multiplier_q[product] <= tprimes_q;
        multiplier_q[PROD_EVENTS]   <= '0;
        factor_q[PROD_S]            <= PW'(alpha_key);
        factor_q[PROD_FULL]         <= PW'(alpha_q);
        factor_q[PROD_LAST]         <= PW'(last_size);
        factor_q[PROD_RAISED]       <= PW'(job_q.group);
        factor_q[PROD_EVENTS]       <= '0;
        klss_factor_q[KLSS_P]      <= PW'(p_groups_now);
        klss_factor_q[KLSS_Q]      <= PW'(q_groups_now);
        klss_factor_q[KLSS_KEY]    <= PW'(key_groups_now);
        klss_factor_q[KLSS_BLOCK]  <= PW'(beta_q);
        klss_factor_q[KLSS_LAST_P] <= PW'(last_p_now);
        klss_factor_q[KLSS_LAST_Q] <= PW'(last_q_now);
      end
    end else if (state_q == SETUP_MULTIPLY || state_q == SETUP_EVENTS) begin
      for (int product = 0; product < PRODUCTS; product++) begin
        product_q[product]    <= product_next[product];
        factor_q[product]     <= factor_q[product] << 1;
        multiplier_q[product] <= multiplier_q[product] >> 1;
      end
      for (int product = 0; product < KLSS_PRODUCTS; product++) begin
        klss_product_q[product] <= klss_next[product];
        klss_factor_q[product]  <= klss_factor_q[product] << 1;
      end
      // the events of a decomposed key: 2 d times kp r' + kq r'
      if (klss && state_q == SETUP_MULTIPLY && cycle_q == 4'd7) begin
        multiplier_q[PROD_EVENTS] <= digits_q << 1;
        factor_q[PROD_EVENTS]     <= klss_next[KLSS_P] + klss_next[KLSS_Q];
        product_q[PROD_EVENTS]    <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Program values
  // ---------------------------------------------------------------------------

  // Each row base adds one region to the one before it. The longest chain,
  // the ksw layout, settles in nine of the twelve cycles of the step, one
  // adder per register, and the sequencer takes its first values in the
  // last cycle.
  logic ring;
  logic others;

  assign ring   = job_q.hrot && (job_q.auto_k != 17'd1);
  assign others = ring && (job_q.polys >= 2'd2);

  always_ff @(posedge clk_i) begin
    if (state_q == SETUP_PREPARE) begin
      logic [3:0]    shift;
      logic [LW-1:0] alpha_key;
      logic [PW-1:0] key_positions_now;
      /* verilator lint_off UNUSEDSIGNAL */  // rounded down to whole beats
      logic [PW-1:0] block;
      logic [PW-1:0] group_block;
      /* verilator lint_on UNUSEDSIGNAL */
      shift = job_q.log_rows;
      alpha_key = (alpha_q < key_level_q) ? alpha_q : key_level_q;
      key_positions_now = klss_product_q[KLSS_KEY] + klss_product_q[KLSS_P];
      block = (klss ? PW'(alpha_key) + PW'(tprimes_q) : PW'(key_level_q) + PW'(job_q.p_count)) +
              product_q[PROD_S] + PW'(7);
      group_block = PW'(tprimes_q) + PW'(beta_q) + klss_product_q[KLSS_BLOCK] + PW'(7);

      par_q.stream_addr <= word0_q;
      par_q.seed <= klss ? '0 : seed_q;
      par_q.key_level <= key_level_q;
      par_q.digits <= digits_q;
      par_q.group <= (job_q.hoist || digits_q < job_q.group) ? digits_q : job_q.group;
      par_q.limbs <= limbs_q;
      par_q.moddown_late <= job_q.level >= LW'(2);
      par_q.events <= RP_EVT_W'(product_q[PROD_EVENTS]);
      par_q.digit_bytes <= (klss ? 32'(key_positions_now) : 32'(key_level_q + job_q.p_count)) <<
                           (job_q.log_n + 5'(LOG_WORD));
      par_q.table_addr <= table_q + (RP_ADDR_W'(job_q.level - LW'(1)) << RP_KEY_LEVEL_SHIFT);
      par_q.table_stride <= 32'({block[PW-1:3], 3'b000}) << 3;
      par_q.words_full <= (klss ? RP_TBL_IDX_W'(alpha_q) + RP_TBL_IDX_W'(tprimes_q) : RP_TBL_IDX_W'(limbs_q)) +
                          RP_TBL_IDX_W'(product_q[PROD_FULL]);
      par_q.words_last <= (klss ? RP_TBL_IDX_W'(last_size_q) + RP_TBL_IDX_W'(tprimes_q) :
                                  RP_TBL_IDX_W'(limbs_q)) + RP_TBL_IDX_W'(product_q[PROD_LAST]);
      par_q.alpha <= alpha_q;
      // the copies of a hoist precede its inverse transforms
      par_q.intt_base    <= (job_q.automorphism && !job_q.eval) ?
          RP_EVT_W'(job_q.level) + ((job_q.polys >= 2'd2) ? RP_EVT_W'(job_q.level) : '0) +
          ((job_q.polys == 2'd3) ? RP_EVT_W'(job_q.level) : '0) :
          ((job_q.hoist && job_q.eval) ? RP_EVT_W'(job_q.level) : '0);
      par_q.eval_flow <= job_q.automorphism || job_q.eval || others;
      par_q.others <= others;
      par_q.ring <= ring;
      par_q.out <= (job_q.automorphism || others) && !job_q.eval;

      // decomposed key
      par_q.klss <= klss;
      par_q.tprimes <= tprimes_q;
      par_q.beta <= beta_q;
      par_q.p_groups <= p_groups_q;
      par_q.groups <= p_groups_q + q_groups_q;
      par_q.last_p <= last_p_q;
      par_q.last_q <= last_q_q;
      par_q.stream_level <= LW'(klss_product_q[KLSS_Q]);
      par_q.stream_key <= LW'(klss_product_q[KLSS_KEY]);
      par_q.stream_p <= LW'(klss_product_q[KLSS_P]);
      par_q.group_table <= group_table_q + (RP_ADDR_W'(job_q.level - LW'(1)) << RP_KEY_LEVEL_SHIFT);
      par_q.group_stride <= 32'({group_block[PW-1:3], 3'b000}) << 3;
      par_q.group_words <= RP_TBL_IDX_W'(tprimes_q) + RP_TBL_IDX_W'(beta_q) +
                           RP_TBL_IDX_W'(klss_product_q[KLSS_BLOCK]);
      par_q.group_words_p <= RP_TBL_IDX_W'(tprimes_q) + RP_TBL_IDX_W'(last_p_q) +
                             RP_TBL_IDX_W'(klss_product_q[KLSS_LAST_P]);
      par_q.group_words_q <= RP_TBL_IDX_W'(tprimes_q) + RP_TBL_IDX_W'(last_q_q) +
                             RP_TBL_IDX_W'(klss_product_q[KLSS_LAST_Q]);
      par_q.block_gap <= (RP_EVT_W'(tprimes_q) << 1) + RP_EVT_W'(3);

      par_q.limb_rows <= RP_ROW_W'(1) << shift;
      par_q.level_rows <= RP_ROW_W'(job_q.level) << shift;
      par_q.p_rows <= RP_ROW_W'(job_q.p_count) << shift;
      par_q.raised_rows <= RP_ROW_W'(limbs_q) << shift;
      par_q.alpha_rows <= RP_ROW_W'(alpha_q) << shift;
      par_q.group_rows <= RP_ROW_W'(product_q[PROD_RAISED]) << shift;
      par_q.ring_rows <= RP_ROW_W'(job_q.group) << shift;
      par_q.t_rows <= RP_ROW_W'(tprimes_q) << shift;
      par_q.beta_rows <= RP_ROW_W'(beta_q) << shift;
      par_q.others_rows  <= (job_q.polys == 2'd3) ? (par_q.level_rows << 1) :
                            ((job_q.polys == 2'd2) ? par_q.level_rows : '0);

      // ksw and auto: X R A W Z Y; hrot: ring A W Z Y X; hoist: X, with R in r;
      // decomposed key: X R AT W E Y, with AT in row_a and E in row_z
      par_q.row_x <= job_q.hrot ? par_q.row_y + par_q.others_rows : job_q.origin[OPD_B];
      par_q.row_r <= job_q.hoist ? job_q.origin[OPD_D] :
                     (job_q.hrot ? job_q.origin[OPD_B] : par_q.row_x + par_q.level_rows);
      par_q.row_a <= par_q.row_r + (job_q.hrot ? (par_q.ring_rows << 1) : par_q.group_rows);
      par_q.row_w <= par_q.row_a + (klss ? (par_q.t_rows << 2) : (par_q.raised_rows << 1));
      par_q.row_w2 <= par_q.row_w + (RP_ROW_W'(job_q.window) << shift);
      par_q.row_z <= par_q.row_w2 + (RP_ROW_W'(job_q.window) << shift);
      par_q.row_y <= par_q.row_z + (klss ? (par_q.raised_rows << 1) : (par_q.p_rows << 1));
      par_q.row_s <= (job_q.automorphism || others) ? par_q.row_y : job_q.origin[OPD_A];
      par_q.row_last <= (job_q.automorphism ? par_q.row_y : job_q.origin[OPD_A]) + par_q.others_rows;
    end
  end

  assign par_o         = par_q;
  assign busy_o        = (state_q != SETUP_IDLE);
  assign ready_o       = (state_q == SETUP_PREPARE) && (32'(cycle_q) == PREP_CYCLES - 1);
  assign fail_o        = record_error || ((state_q == SETUP_CHECK) && check_failed);
  assign fail_code_o   = record_error ? ERR_MEM : ERR_INV;
  assign fail_detail_o = record_error ? INV_NONE : check_detail;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> (state_q == SETUP_IDLE));
  request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rec_rd_req_o.valid && !rec_rd_rsp_i.ready) |=> (rec_rd_req_o.valid && $stable(
      rec_rd_req_o.addr
  )));
  no_stray_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_rd_rsp_i.data_valid |-> (state_q == SETUP_DATA));
  count_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SETUP_COUNT && !malformed) |-> (32'(count_q) <= CFG.limbs_max));
  group_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ready_o |-> (par_q.group != '0 && (job_q.hoist || 32'(job_q.group) <= rp_group_max(
      CFG
  ))));
  one_program :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> !(job_i.hoist && job_i.hrot) && !((job_i.hoist || job_i.hrot) && job_i.automorphism));

  // decomposed key
  klss_only_ksw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (job_i.tprimes == '0 || (!job_i.hoist && !job_i.hrot && job_i.tprimes <= job_i.a_count)));
  klss_events_round :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == SETUP_EVENTS) |-> klss);
  klss_groups_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SETUP_COUNT && !malformed && klss && !kind_bad && !beta_bad) |->
      (beta_count_q <= key_level_q || beta_count_q <= job_q.p_count || beta_count_q <= job_q.level));
  klss_values :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ready_o && par_q.klss) |->
      (par_q.tprimes != '0 && par_q.beta != '0 && par_q.group == par_q.digits &&
       32'(par_q.stream_p) + 32'(par_q.stream_level) <= 32'(127) &&
       32'(par_q.stream_level) <= 32'(par_q.stream_key) &&
       32'(par_q.p_groups) * 32'(par_q.beta) >= 32'(job_q.p_count) &&
       (32'(par_q.p_groups) - 1) * 32'(par_q.beta) < 32'(job_q.p_count) &&
       (32'(par_q.groups) - 32'(par_q.p_groups)) * 32'(par_q.beta) >= 32'(job_q.level) &&
       (32'(par_q.groups) - 32'(par_q.p_groups) - 1) * 32'(par_q.beta) < 32'(job_q.level) &&
       32'(par_q.stream_p) == 32'(par_q.p_groups) * 32'(par_q.tprimes) &&
       32'(par_q.events) == 32'(par_q.digits) * 2 * (32'(par_q.stream_p) + 32'(par_q.stream_level)) &&
       32'(par_q.group_words) == 32'(par_q.tprimes) + 32'(par_q.beta) * (32'(par_q.tprimes) + 1) &&
       32'(par_q.group_words_p) == 32'(par_q.tprimes) + 32'(par_q.last_p) * (32'(par_q.tprimes) + 1) &&
       32'(par_q.group_words_q) == 32'(par_q.tprimes) + 32'(par_q.last_q) * (32'(par_q.tprimes) + 1)));
  hybrid_values :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ready_o && !par_q.klss) |-> (par_q.seed == seed_q && beta_q == '0 && tprimes_q == '0));
`endif

endmodule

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
    SETUP_CHECK,
    SETUP_PREPARE
  } setup_e;

  // products of the multiply step
  localparam int unsigned PROD_S = 0;  // alpha' (L + k - alpha'), the digit stride
  localparam int unsigned PROD_FULL = 1;  // alpha (l + k - alpha)
  localparam int unsigned PROD_LAST = 2;  // size (l + k - size) of the last digit
  localparam int unsigned PROD_RAISED = 3;  // g (l + k); hrot: g' (l + k)
  localparam int unsigned PROD_EVENTS = 4;  // d (l + k)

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
  // Digit count by accumulation
  // ---------------------------------------------------------------------------

  // d = ceil(l / alpha) and ceil(L / alpha), at most one step per Q prime
  logic          reach_level;
  logic          reach_key;
  logic          count_done;
  logic          malformed;
  logic [LW-1:0] digits_now;

  assign reach_level = sum_q >= 9'(job_q.level);
  assign reach_key = sum_q >= 9'(key_level_q);
  assign count_done  = (state_q == SETUP_COUNT) && (dnum_done_q || reach_key) &&
                       (digits_found_q || reach_level);
  assign digits_now = digits_found_q ? digits_q : count_q;
  assign malformed = (alpha_q == '0) || (key_level_q == '0) || (key_level_q > job_q.q_count);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic        check_failed;
  rp_invalid_e check_detail;

  always_comb begin
    logic [LW-1:0] window_need;
    window_need  = (job_q.group < digits_q) ? job_q.group : digits_q;
    check_failed = 1'b1;
    check_detail = INV_DNUM;
    if (malformed || dnum_found_q != dnum_q || dnum_q != job_q.dnum ||
        (job_q.hrot && alpha_q != job_q.raised_alpha)) begin
      check_detail = INV_DNUM;
    end else if (job_q.level > key_level_q) begin
      check_detail = INV_LEVEL;
    end else if (!job_q.hoist && job_q.window < window_need) begin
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
          if (malformed) begin
            state_q <= SETUP_CHECK;
          end else if (count_done) begin
            state_q <= SETUP_MULTIPLY;
            cycle_q <= '0;
          end
        end
        SETUP_MULTIPLY: begin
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
      sum_q          <= {1'b0, rec_rd_rsp_i.data[335:328]};
      count_q        <= LW'(1);
      digits_found_q <= 1'b0;
      dnum_done_q    <= 1'b0;
      dnum_found_q   <= '0;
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
      if (!count_done) begin
        sum_q   <= sum_q + 9'(alpha_q);
        count_q <= count_q + LW'(1);
      end
    end

    // one multiplier bit per cycle, five products at once
    if (count_done) begin
      logic [LW-1:0] alpha_key;
      logic [LW-1:0] last_size;
      alpha_key = (alpha_q < key_level_q) ? alpha_q : key_level_q;
      last_size = job_q.level - ((!digits_found_q && reach_level) ? LW'(sum_q - 9'(alpha_q)) :
                                                                   last_first_q);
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
      product_q                 <= '0;
    end else if (state_q == SETUP_MULTIPLY) begin
      for (int product = 0; product < PRODUCTS; product++) begin
        if (multiplier_q[product][0]) product_q[product] <= product_q[product] + factor_q[product];
        factor_q[product]     <= factor_q[product] << 1;
        multiplier_q[product] <= multiplier_q[product] >> 1;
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
      /* verilator lint_off UNUSEDSIGNAL */  // rounded down to whole beats
      logic [PW-1:0] block;
      /* verilator lint_on UNUSEDSIGNAL */
      shift = job_q.log_rows;
      block = PW'(key_level_q) + PW'(job_q.p_count) + product_q[PROD_S] + PW'(7);

      par_q.stream_addr <= word0_q;
      par_q.seed <= seed_q;
      par_q.key_level <= key_level_q;
      par_q.digits <= digits_q;
      par_q.group <= (job_q.hoist || digits_q < job_q.group) ? digits_q : job_q.group;
      par_q.limbs <= limbs_q;
      par_q.moddown_late <= job_q.level >= LW'(2);
      par_q.events <= RP_EVT_W'(product_q[PROD_EVENTS]);
      par_q.digit_bytes <= 32'(key_level_q + job_q.p_count) << (job_q.log_n + 5'(LOG_WORD));
      par_q.table_addr <= table_q + (RP_ADDR_W'(job_q.level - LW'(1)) << RP_KEY_LEVEL_SHIFT);
      par_q.table_stride <= 32'({block[PW-1:3], 3'b000}) << 3;
      par_q.words_full <= RP_TBL_IDX_W'(limbs_q) + RP_TBL_IDX_W'(product_q[PROD_FULL]);
      par_q.words_last <= RP_TBL_IDX_W'(limbs_q) + RP_TBL_IDX_W'(product_q[PROD_LAST]);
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

      par_q.limb_rows <= RP_ROW_W'(1) << shift;
      par_q.level_rows <= RP_ROW_W'(job_q.level) << shift;
      par_q.p_rows <= RP_ROW_W'(job_q.p_count) << shift;
      par_q.raised_rows <= RP_ROW_W'(limbs_q) << shift;
      par_q.alpha_rows <= RP_ROW_W'(alpha_q) << shift;
      par_q.group_rows <= RP_ROW_W'(product_q[PROD_RAISED]) << shift;
      par_q.ring_rows <= RP_ROW_W'(job_q.group) << shift;
      par_q.others_rows  <= (job_q.polys == 2'd3) ? (par_q.level_rows << 1) :
                            ((job_q.polys == 2'd2) ? par_q.level_rows : '0);

      // ksw and auto: X R A W Z Y; hrot: ring A W Z Y X; hoist: X, with R in r
      par_q.row_x <= job_q.hrot ? par_q.row_y + par_q.others_rows : job_q.origin[OPD_B];
      par_q.row_r <= job_q.hoist ? job_q.origin[OPD_D] :
                     (job_q.hrot ? job_q.origin[OPD_B] : par_q.row_x + par_q.level_rows);
      par_q.row_a <= par_q.row_r + (job_q.hrot ? (par_q.ring_rows << 1) : par_q.group_rows);
      par_q.row_w <= par_q.row_a + (par_q.raised_rows << 1);
      par_q.row_w2 <= par_q.row_w + (RP_ROW_W'(job_q.window) << shift);
      par_q.row_z <= par_q.row_w2 + (RP_ROW_W'(job_q.window) << shift);
      par_q.row_y <= par_q.row_z + (par_q.p_rows << 1);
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
`endif

endmodule

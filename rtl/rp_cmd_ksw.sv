// =============================================================================
// rp_cmd_ksw.sv : key-switching and automorphism program sequencer
// =============================================================================

module rp_cmd_ksw
  import rp_pkg::*;
  import rp_cmd_pkg::*;
#(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  rp_cmd_job_t                   job_i,
    output logic                          busy_o,
    output rp_mrd_req_t                   rec_rd_req_o,
    input  rp_mrd_rsp_t                   rec_rd_rsp_i,
    input  logic           [RP_UNITS-1:0] push_ready_i,
    output logic                          fire_o,
    output logic                          last_o,
    output rp_unit_e                      unit_o,
    output rp_uop_hdr_t                   hdr_o,
    output logic           [RP_EVT_W-1:0] events_o,
    output rp_lane_uop_t                  lane_o,
    output rp_bconv_uop_t                 bconv_o,
    output rp_csr_uop_t                   csr_o,
    output rp_stream_uop_t                stream_o,
    output rp_auto_uop_t                  auto_o,
    output logic                          close_o,
    output rp_err_t                       fail_o,
    output rp_invalid_e                   fail_detail_o
);

  localparam int unsigned LW = RP_CMD_LEVEL_W;
  localparam int unsigned EW = RP_EVT_W;
  localparam int unsigned RW = RP_ROW_W;

  typedef enum logic [4:0] {
    KSW_IDLE,
    KSW_SETUP,
    KSW_KEY,       // DMA_KEY stream
    KSW_PRNG,      // PRNG stream
    KSW_AUTO_NTT,  // auto, coefficient input: transform of one limb into X
    KSW_AUTO,      // permutation of one limb into Y
    KSW_INTT,      // inverse transform of x into X
    KSW_GROUP,     // group set-up, no micro-operation
    KSW_CSR,       // digit constants
    KSW_DNOP,      // wait for the digit constants
    KSW_DIGIT,     // ModUp of one digit
    KSW_LIMB,      // copy or transform of one limb of one raised digit
    KSW_KNOP,      // wait for the streamed key words
    KSW_PNOP,      // wait for the regenerated key words
    KSW_IP,        // inner product of one limb
    KSW_ZINTT,     // P accumulators to the coefficient domain
    KSW_EXT,       // moddown extension of one half
    KSW_FIX,       // dst or accumulators into the domain of the fused step
    KSW_FUSED,     // (A - dst) P^-1, plus the input polynomial
    KSW_OUT        // auto, coefficient input: dst back to the coefficient domain
  } ksw_state_e;

  // ---------------------------------------------------------------------------
  // Set-up: record and program values
  // ---------------------------------------------------------------------------

  ksw_state_e      state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the walker fields
  rp_cmd_job_t     job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  rp_cmd_ksw_par_t par;
  logic            setup_busy;
  logic            setup_ready;
  logic            setup_fail;
  rp_err_code_e    setup_code;

  rp_cmd_ksw_setup #(
      .CFG(CFG)
  ) u_setup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .job_i        (job_i),
      .rec_rd_req_o (rec_rd_req_o),
      .rec_rd_rsp_i (rec_rd_rsp_i),
      .busy_o       (setup_busy),
      .ready_o      (setup_ready),
      .fail_o       (setup_fail),
      .fail_code_o  (setup_code),
      .fail_detail_o(fail_detail_o),
      .par_o        (par)
  );

  assign close_o      = setup_fail;
  assign fail_o.valid = setup_fail;
  assign fail_o.ctx   = job_q.ctx;
  assign fail_o.code  = setup_code;

  // ---------------------------------------------------------------------------
  // Loop state
  // ---------------------------------------------------------------------------

  logic                         eval_input;  // x in the evaluation domain
  logic [          1:0]         outer_q;  // polynomial p or half h
  logic [       LW-1:0]         inner_q;  // limb
  logic [       RW-1:0]         inner_rows_q;
  logic [       EW-1:0]         lane_count_q;  // events emitted by this command
  logic [       EW-1:0]         bconv_count_q;
  logic [       EW-1:0]         auto_count_q;
  logic [       EW-1:0]         csr_count_q;
  logic [       EW-1:0]         key_count_q;  // limb-digits before this position
  logic [          8:0]         slot_q;

  // digits in command order
  logic [       LW-1:0]         digit_index_q;
  logic [       LW-1:0]         digit_first_q;
  logic [       LW-1:0]         digit_left_q;  // l - first
  logic [       RW-1:0]         digit_src_q;
  logic [RP_ADDR_W-1:0]         table_addr_q;
  logic [       EW-1:0]         digit_done_q;  // bconv count of the last BOP_DIGIT
  logic                         digit_any_q;

  // the group and its digit a
  logic [       LW-1:0]         group_first_q;
  logic [       LW-1:0]         group_size_q;
  logic [       EW-1:0]         group_base_q;
  logic                         group_first_one_q;
  logic                         group_last_q;
  logic [       LW-1:0]         member_q;
  logic [       LW-1:0]         member_first_q;
  logic [       RW-1:0]         member_rows_q;  // R + a (l + k) limbs, plus the limb
  logic [       EW-1:0]         member_wait_q;

  // limb position in stream order
  logic [       LW-1:0]         position_q;
  logic [       LW-1:0]         limb_q;
  logic [       LW-1:0]         prime_q;
  logic [       RW-1:0]         limb_rows_q;
  logic                         p_limb_q;
  logic                         positions_done_q;

  // counts that later waits name
  logic [       EW-1:0]         ip_p_last_q;  // BOP_IP of position k - 1, last group
  logic [       EW-1:0]         ip_q_first_q;  // BOP_IP of position k, last group
  logic [       EW-1:0]         ip_wait_q;  // BOP_IP of Q limb i, last group
  logic [          1:0][EW-1:0] zintt_done_q;
  logic [          1:0][EW-1:0] ext_done_q;

  assign eval_input = job_q.automorphism || job_q.eval;

  // ---------------------------------------------------------------------------
  // Loop bounds and the next state
  // ---------------------------------------------------------------------------

  logic     [LW-1:0] inner_count;
  logic     [   1:0] outer_count;
  logic              inner_last;
  logic              loop_last;
  rp_unit_e          unit;
  logic              emitting;
  logic              fire;
  logic              done;

  always_comb begin
    inner_count = job_q.level;
    outer_count = 2'd2;
    unique case (state_q)
      KSW_AUTO_NTT, KSW_AUTO: outer_count = job_q.polys;
      KSW_INTT: outer_count = 2'd1;
      KSW_ZINTT: inner_count = job_q.p_count;
      KSW_EXT: inner_count = LW'(1);
      default: ;
    endcase
    inner_last = (inner_q + LW'(1)) == inner_count;
    loop_last  = inner_last && ((outer_q + 2'd1) == outer_count);

    unique case (state_q)
      KSW_KEY: unit = UNIT_DMA_KEY;
      KSW_PRNG: unit = UNIT_PRNG;
      KSW_AUTO: unit = UNIT_AUTO;
      KSW_CSR: unit = UNIT_CSR;
      KSW_DNOP, KSW_DIGIT, KSW_KNOP, KSW_PNOP, KSW_IP, KSW_EXT: unit = UNIT_BCONV;
      KSW_AUTO_NTT, KSW_INTT, KSW_LIMB, KSW_ZINTT, KSW_FIX, KSW_FUSED, KSW_OUT: unit = UNIT_LANE;
      default: unit = UNIT_NONE;
    endcase
    emitting = (unit != UNIT_NONE);
  end

  assign fire = emitting && push_ready_i[unit];
  assign done = fire && loop_last &&
                (((state_q == KSW_FUSED) && !(job_q.automorphism && !job_q.eval)) ||
                 (state_q == KSW_OUT));

  // values of the limb position after this one
  logic          position_last;
  logic [LW-1:0] next_limb;
  logic [LW-1:0] next_prime;
  logic [RW-1:0] next_limb_rows;
  logic          next_p_limb;

  always_comb begin
    position_last = (position_q + LW'(1)) == par.limbs;
    if ((position_q + LW'(1)) == job_q.p_count) begin
      next_limb      = '0;
      next_prime     = '0;
      next_limb_rows = '0;
      next_p_limb    = 1'b0;
    end else begin
      next_limb      = limb_q + LW'(1);
      next_prime     = prime_q + LW'(1);
      next_limb_rows = limb_rows_q + par.limb_rows;
      next_p_limb    = p_limb_q;
    end
  end

  // group size and the moddown position
  logic [LW-1:0] digits_left;
  logic          member_in_digit;
  logic [LW-1:0] digit_size;
  logic          digit_final;
  logic [   8:0] slot_sum;

  assign digits_left = par.digits - digit_index_q;
  assign digit_size = (digit_left_q < par.alpha) ? digit_left_q : par.alpha;
  assign digit_final = (digit_index_q + LW'(1)) == par.digits;
  assign member_in_digit = !p_limb_q && (limb_q >= member_first_q) &&
                           ({1'b0, limb_q} < ({1'b0, member_first_q} + {1'b0, par.alpha}));
  assign slot_sum = slot_q + 9'(group_size_q);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= KSW_IDLE;
    end else begin
      unique case (state_q)
        KSW_IDLE: begin
          if (start_i) state_q <= KSW_SETUP;
        end
        KSW_SETUP: begin
          if (setup_ready) begin
            state_q <= KSW_KEY;
          end else if (!setup_busy) begin
            state_q <= KSW_IDLE;
          end
        end
        KSW_KEY: begin
          if (fire) state_q <= KSW_PRNG;
        end
        KSW_PRNG: begin
          if (fire) begin
            if (job_q.automorphism) begin
              state_q <= job_q.eval ? KSW_AUTO : KSW_AUTO_NTT;
            end else begin
              state_q <= job_q.eval ? KSW_INTT : KSW_GROUP;
            end
          end
        end
        KSW_AUTO_NTT: begin
          if (fire) state_q <= KSW_AUTO;
        end
        KSW_AUTO: begin
          if (fire) state_q <= loop_last ? KSW_INTT : (job_q.eval ? KSW_AUTO : KSW_AUTO_NTT);
        end
        KSW_INTT: begin
          if (fire && loop_last) state_q <= KSW_GROUP;
        end
        KSW_GROUP: begin
          state_q <= KSW_CSR;
        end
        KSW_CSR: begin
          if (fire) state_q <= KSW_DNOP;
        end
        KSW_DNOP: begin
          if (fire) state_q <= KSW_DIGIT;
        end
        KSW_DIGIT: begin
          if (fire) state_q <= ((member_q + LW'(1)) == group_size_q) ? KSW_LIMB : KSW_CSR;
        end
        KSW_LIMB: begin
          if (fire && (member_q + LW'(1)) == group_size_q) state_q <= KSW_KNOP;
        end
        KSW_KNOP: begin
          if (fire) state_q <= KSW_PNOP;
        end
        KSW_PNOP: begin
          if (fire) state_q <= KSW_IP;
        end
        KSW_IP: begin
          if (fire) begin
            if (group_last_q && position_q == (job_q.p_count + LW'(par.moddown_late))) begin
              state_q <= KSW_ZINTT;
            end else if (!position_last) begin
              state_q <= KSW_LIMB;
            end else begin
              state_q <= group_last_q ? KSW_FIX : KSW_GROUP;
            end
          end
        end
        KSW_ZINTT: begin
          if (fire && loop_last) state_q <= KSW_EXT;
        end
        KSW_EXT: begin
          if (fire && loop_last) begin
            state_q <= !positions_done_q ? KSW_LIMB : KSW_FIX;
          end
        end
        KSW_FIX: begin
          if (fire && loop_last) state_q <= KSW_FUSED;
        end
        KSW_FUSED: begin
          if (fire && loop_last) state_q <= done ? KSW_IDLE : KSW_OUT;
        end
        KSW_OUT: begin
          if (done) state_q <= KSW_IDLE;
        end
        default: state_q <= KSW_IDLE;
      endcase
    end
  end

  // Wait of the fused step and of the inverse transforms of the accumulators:
  // the BOP_IP of Q limb i. Positions k + i are three bconv micro-operations
  // apart, five across the moddown pass that follows position k + e.
  logic [EW-1:0] ip_wait_next;

  assign ip_wait_next = inner_last ? ip_q_first_q :
                        ip_wait_q + ((inner_q == LW'(par.moddown_late)) ? EW'(5) : EW'(3));

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      job_q <= job_i;
    end

    // counts of the command
    if (state_q == KSW_SETUP) begin
      lane_count_q      <= '0;
      bconv_count_q     <= '0;
      auto_count_q      <= '0;
      csr_count_q       <= '0;
      key_count_q       <= '0;
      slot_q            <= '0;
      outer_q           <= '0;
      inner_q           <= '0;
      inner_rows_q      <= '0;
      digit_index_q     <= '0;
      digit_first_q     <= '0;
      digit_any_q       <= 1'b0;
      group_first_one_q <= 1'b1;
    end else if (fire) begin
      if (unit == UNIT_LANE) lane_count_q <= lane_count_q + EW'(1);
      if (unit == UNIT_BCONV) bconv_count_q <= bconv_count_q + EW'(1);
      if (unit == UNIT_AUTO) auto_count_q <= auto_count_q + EW'(1);
      if (unit == UNIT_CSR) csr_count_q <= csr_count_q + EW'(1);
    end

    // the (outer, inner) loops; the transform into X does not advance it
    if (fire && state_q inside {KSW_AUTO, KSW_INTT, KSW_ZINTT, KSW_EXT, KSW_FIX, KSW_FUSED, KSW_OUT}) begin
      if (!inner_last) begin
        inner_q      <= inner_q + LW'(1);
        inner_rows_q <= inner_rows_q + par.limb_rows;
      end else begin
        inner_q      <= '0;
        inner_rows_q <= '0;
        outer_q      <= loop_last ? 2'd0 : outer_q + 2'd1;
      end
    end

    unique case (state_q)
      KSW_KEY: begin
        digit_left_q <= job_q.level;
        digit_src_q  <= eval_input ? par.row_x : par.row_last;
        table_addr_q <= par.table_addr;
      end

      KSW_GROUP: begin
        group_first_q <= digit_first_q;
        group_size_q  <= (digits_left < par.group) ? digits_left : par.group;
        group_last_q  <= digits_left <= par.group;
        group_base_q  <= bconv_count_q;
        member_q      <= '0;
        member_rows_q <= par.row_r;
      end

      KSW_DIGIT: begin
        if (fire) begin
          digit_index_q <= digit_index_q + LW'(1);
          digit_first_q <= digit_first_q + par.alpha;
          digit_left_q  <= digit_left_q - digit_size;
          digit_src_q   <= digit_src_q + par.alpha_rows;
          table_addr_q  <= table_addr_q + RP_ADDR_W'(par.table_stride);
          digit_done_q  <= bconv_count_q + EW'(1);
          digit_any_q   <= 1'b1;
          if ((member_q + LW'(1)) == group_size_q) begin
            // first position: P prime 0, natural limb l
            position_q       <= '0;
            limb_q           <= job_q.level;
            prime_q          <= job_q.q_count;
            limb_rows_q      <= par.level_rows;
            p_limb_q         <= 1'b1;
            positions_done_q <= 1'b0;
            member_q         <= '0;
            member_first_q   <= group_first_q;
            member_rows_q    <= par.row_r + par.level_rows;
            member_wait_q    <= group_base_q + EW'(2);
          end else begin
            member_q      <= member_q + LW'(1);
            member_rows_q <= member_rows_q + par.raised_rows;
          end
        end
      end

      KSW_LIMB: begin
        if (fire) begin
          member_q       <= member_q + LW'(1);
          member_first_q <= member_first_q + par.alpha;
          member_rows_q  <= member_rows_q + par.raised_rows;
          member_wait_q  <= member_wait_q + EW'(2);
        end
      end

      KSW_IP: begin
        if (fire) begin
          key_count_q <= key_count_q + EW'(group_size_q);
          slot_q      <= (slot_sum >= 9'(job_q.window)) ? slot_sum - 9'(job_q.window) : slot_sum;
          if (group_last_q && (position_q + LW'(1)) == job_q.p_count) begin
            ip_p_last_q <= bconv_count_q + EW'(1);
          end
          if (group_last_q && position_q == job_q.p_count) begin
            ip_q_first_q <= bconv_count_q + EW'(1);
          end
          position_q       <= position_q + LW'(1);
          limb_q           <= next_limb;
          prime_q          <= next_prime;
          limb_rows_q      <= next_limb_rows;
          p_limb_q         <= next_p_limb;
          positions_done_q <= position_last;
          member_q         <= '0;
          member_first_q   <= group_first_q;
          member_rows_q    <= par.row_r + next_limb_rows;
          member_wait_q    <= group_base_q + EW'(2);
          if (position_last) begin
            group_first_one_q <= 1'b0;
          end
        end
      end

      KSW_ZINTT: begin
        if (fire && inner_last) zintt_done_q[outer_q[0]] <= lane_count_q + EW'(1);
      end

      KSW_EXT: begin
        if (fire) ext_done_q[outer_q[0]] <= bconv_count_q + EW'(1);
        ip_wait_q <= ip_q_first_q;
      end

      KSW_FIX, KSW_FUSED: begin
        if (fire) begin
          ip_wait_q <= ip_wait_next;
        end
      end

      default: ;
    endcase

    // the group that ends with its last position enters the fix-up with
    // the wait of Q limb 0
    if (state_q == KSW_IP && fire && position_last) begin
      ip_wait_q <= (group_last_q && position_q == job_q.p_count) ? bconv_count_q + EW'(1) :
                   ip_q_first_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Micro-operation
  // ---------------------------------------------------------------------------

  function automatic logic [RW-1:0] poly_rows(logic [1:0] index, logic [RW-1:0] stride);
    unique case (index)
      2'd0:    return '0;
      2'd1:    return stride;
      default: return stride << 1;
    endcase
  endfunction

  rp_uop_hdr_t          hdr;
  rp_unit_e             wait_unit;
  logic        [EW-1:0] wait_count;
  logic        [RW-1:0] half_level;  // h l limbs
  logic        [RW-1:0] half_raised;  // h (l + k) limbs
  logic        [RW-1:0] half_p;  // h k limbs
  logic        [RW-1:0] poly_level;  // p l limbs
  logic                 fused_add;

  assign half_level = poly_rows(outer_q, par.level_rows);
  assign half_raised = poly_rows(outer_q, par.raised_rows);
  assign half_p = poly_rows(outer_q, par.p_rows);
  assign poly_level = half_level;
  assign fused_add   = ((outer_q == 2'd0) && (job_q.polys >= 2'd2)) ||
                       ((outer_q == 2'd1) && (job_q.polys == 2'd3));

  always_comb begin
    wait_unit  = UNIT_NONE;
    wait_count = '0;
    unique case (state_q)
      KSW_AUTO_NTT: begin
        if (outer_q != 2'd0) begin
          wait_unit  = UNIT_AUTO;
          wait_count = auto_count_q - EW'(job_q.level) + EW'(1);
        end
      end
      KSW_AUTO: begin
        if (!job_q.eval) begin
          wait_unit  = UNIT_LANE;
          wait_count = lane_count_q;
        end
      end
      KSW_INTT: begin
        if (job_q.automorphism) begin
          wait_unit  = UNIT_AUTO;
          wait_count = auto_count_q - EW'(job_q.level) + EW'(inner_q) + EW'(1);
        end
      end
      KSW_CSR: begin
        if (digit_any_q) begin
          wait_unit  = UNIT_BCONV;
          wait_count = digit_done_q;
        end
      end
      KSW_DNOP: begin
        wait_unit  = UNIT_CSR;
        wait_count = csr_count_q;
      end
      KSW_DIGIT: begin
        if (eval_input) begin
          wait_unit  = UNIT_LANE;
          wait_count = par.intt_base + EW'(digit_first_q) + EW'(digit_size);
        end
      end
      KSW_LIMB: begin
        if (!member_in_digit || !group_first_one_q) begin
          wait_unit  = UNIT_BCONV;
          wait_count = member_wait_q;
        end
      end
      KSW_KNOP: begin
        wait_unit  = UNIT_DMA_KEY;
        wait_count = key_count_q + EW'(group_size_q);
      end
      KSW_PNOP: begin
        wait_unit  = UNIT_PRNG;
        wait_count = key_count_q + EW'(group_size_q);
      end
      KSW_IP: begin
        wait_unit  = UNIT_LANE;
        wait_count = lane_count_q;
      end
      KSW_ZINTT: begin
        wait_unit  = UNIT_BCONV;
        wait_count = ip_p_last_q;
      end
      KSW_EXT: begin
        wait_unit  = UNIT_LANE;
        wait_count = zintt_done_q[outer_q[0]];
      end
      KSW_FIX: begin
        if (!eval_input) begin
          wait_unit  = UNIT_BCONV;
          wait_count = ip_wait_q;
        end else if (inner_q == '0) begin
          wait_unit  = UNIT_BCONV;
          wait_count = ext_done_q[outer_q[0]];
        end
      end
      KSW_FUSED: begin
        wait_unit  = UNIT_BCONV;
        wait_count = (!eval_input && outer_q == 2'd0 && inner_q == '0) ? ext_done_q[1] : ip_wait_q;
      end
      default: ;
    endcase

    hdr            = '0;
    hdr.ctx        = job_q.ctx;
    hdr.skip       = 1'b0;
    hdr.wait_unit  = wait_unit;
    hdr.wait_count = wait_count;
  end

  always_comb begin
    lane_o          = '0;
    lane_o.hdr      = hdr;
    lane_o.op       = LOP_NTT;
    lane_o.set      = job_q.set;
    lane_o.log_n    = job_q.log_n;
    lane_o.prime    = RP_PRIME_W'(inner_q);

    bconv_o         = '0;
    bconv_o.hdr     = hdr;
    bconv_o.op      = BOP_NOP;
    bconv_o.set     = job_q.set;
    bconv_o.log_n   = job_q.log_n;
    bconv_o.level   = (RP_PRIME_W + 1)'(job_q.level);
    bconv_o.p_count = (RP_PRIME_W + 1)'(job_q.p_count);
    bconv_o.q_count = (RP_PRIME_W + 1)'(job_q.q_count);

    unique case (state_q)
      KSW_AUTO_NTT: begin
        lane_o.src_a = job_q.origin[OPD_A] + poly_level + inner_rows_q;
        lane_o.dst   = par.row_x + inner_rows_q;
      end
      KSW_INTT: begin
        lane_o.op    = LOP_INTT;
        lane_o.src_a = par.row_last + inner_rows_q;
        lane_o.dst   = par.row_x + inner_rows_q;
      end
      KSW_LIMB: begin
        lane_o.prime = RP_PRIME_W'(prime_q);
        lane_o.op    = (member_in_digit && eval_input) ? LOP_COPY : LOP_NTT;
        lane_o.src_a = member_in_digit ? par.row_last + limb_rows_q : member_rows_q;
        lane_o.dst   = member_rows_q;
      end
      KSW_ZINTT: begin
        lane_o.op    = LOP_INTT;
        lane_o.prime = RP_PRIME_W'(job_q.q_count + inner_q);
        lane_o.src_a = par.row_a + half_raised + par.level_rows + inner_rows_q;
        lane_o.dst   = par.row_z + half_p + inner_rows_q;
      end
      KSW_FIX: begin
        lane_o.op = eval_input ? LOP_NTT : LOP_INTT;
        lane_o.src_a = eval_input ? job_q.origin[OPD_D] + half_level + inner_rows_q :
                                    par.row_a + half_raised + inner_rows_q;
        lane_o.dst = lane_o.src_a;
      end
      KSW_FUSED: begin
        lane_o.op       = fused_add ? LOP_FMS : LOP_SMUL;
        lane_o.src_a    = par.row_a + half_raised + inner_rows_q;
        lane_o.src_b    = job_q.origin[OPD_D] + half_level + inner_rows_q;
        lane_o.src_c    = fused_add ? par.row_s + half_level + inner_rows_q : '0;
        lane_o.dst      = lane_o.src_b;
        lane_o.lookup   = 1'b1;
        lane_o.constant = 64'(TBL_MD_PINV) + 64'(inner_q);
      end
      KSW_OUT: begin
        lane_o.op    = LOP_INTT;
        lane_o.src_a = job_q.origin[OPD_D] + half_level + inner_rows_q;
        lane_o.dst   = lane_o.src_a;
      end
      default: ;
    endcase

    unique case (state_q)
      KSW_DIGIT: begin
        bconv_o.op      = BOP_DIGIT;
        bconv_o.first   = (RP_PRIME_W + 1)'(digit_first_q);
        bconv_o.count   = (RP_PRIME_W + 1)'(digit_size);
        bconv_o.src_row = digit_src_q;
        bconv_o.dst_row = member_rows_q;
      end
      KSW_IP: begin
        bconv_o.op       = BOP_IP;
        bconv_o.first    = (RP_PRIME_W + 1)'(prime_q);
        bconv_o.count    = (RP_PRIME_W + 1)'(group_size_q);
        bconv_o.partial  = !group_first_one_q;
        bconv_o.window   = job_q.window;
        bconv_o.slot     = slot_q[7:0];
        bconv_o.src_row  = par.row_r + limb_rows_q;
        bconv_o.src_step = par.raised_rows;
        bconv_o.aux_row  = par.row_w;
        bconv_o.aux2_row = par.row_w2;
        bconv_o.dst_row  = par.row_a + limb_rows_q;
        bconv_o.dst2_row = par.row_a + par.raised_rows + limb_rows_q;
      end
      KSW_EXT: begin
        bconv_o.op      = BOP_EXT_PQ;
        bconv_o.src_row = par.row_z + half_p;
        bconv_o.dst_row = job_q.origin[OPD_D] + half_level;
      end
      default: ;
    endcase

    csr_o = '0;
    csr_o.hdr = hdr;
    csr_o.op = CSR_DIGIT;
    csr_o.set = job_q.set;
    csr_o.addr = table_addr_q;
    csr_o.words = digit_final ? par.words_last : par.words_full;
    csr_o.size = (RP_PRIME_W + 1)'(digit_size);
    csr_o.targets = (RP_PRIME_W + 1)'(par.limbs - digit_size);

    stream_o = '0;
    stream_o.hdr = hdr;
    stream_o.set = job_q.set;
    stream_o.log_n = job_q.log_n;
    stream_o.addr = par.stream_addr;
    stream_o.digit_bytes = par.digit_bytes;
    stream_o.seed = par.seed;
    stream_o.level = (RP_PRIME_W + 1)'(job_q.level);
    stream_o.key_level = (RP_PRIME_W + 1)'(par.key_level);
    stream_o.q_count = (RP_PRIME_W + 1)'(job_q.q_count);
    stream_o.p_count = (RP_PRIME_W + 1)'(job_q.p_count);
    stream_o.digits = (RP_PRIME_W + 1)'(par.digits);
    stream_o.group = (RP_PRIME_W + 1)'(par.group);
    stream_o.window = job_q.window;
    stream_o.window_row = (state_q == KSW_PRNG) ? par.row_w2 : par.row_w;

    auto_o = '0;
    auto_o.hdr = hdr;
    auto_o.log_n = job_q.log_n;
    auto_o.k = job_q.auto_k;
    auto_o.src_row = job_q.eval ? job_q.origin[OPD_A] + poly_level + inner_rows_q :
                                  par.row_x + inner_rows_q;
    auto_o.dst_row = par.row_y + poly_level + inner_rows_q;
  end

  assign busy_o   = (state_q != KSW_IDLE);
  assign fire_o   = fire;
  assign last_o   = done;
  assign unit_o   = unit;
  assign hdr_o    = hdr;
  assign events_o = (unit == UNIT_DMA_KEY || unit == UNIT_PRNG) ? par.events : EW'(1);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (state_q == KSW_IDLE || done));
  ksw_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (job_i.prog == PROG_KSW && job_i.level != '0 && job_i.p_count != '0 &&
                 job_i.polys != '0));
  group_fits_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == KSW_IP) |-> (group_size_q != '0 && 9'(group_size_q) <= 9'(job_q.window) &&
                             slot_q < 9'(job_q.window)));
  digits_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == KSW_DIGIT) |-> (digit_index_q < par.digits && digit_size != '0));
  all_events_waited :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done |-> (key_count_q == par.events));
`endif

endmodule

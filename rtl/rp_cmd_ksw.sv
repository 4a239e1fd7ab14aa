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
    output rp_invalid_e                   fail_detail_o,
    output rp_cmd_raised_t                raised_o
);

  localparam int unsigned LW = RP_CMD_LEVEL_W;
  localparam int unsigned EW = RP_EVT_W;
  localparam int unsigned RW = RP_ROW_W;


  // ---------------------------------------------------------------------------
  // Set-up: record and program values
  // ---------------------------------------------------------------------------

  rp_cmd_ksw_step_e state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the walker fields
  rp_cmd_job_t      job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  rp_cmd_ksw_par_t  par;
  logic             setup_busy;
  logic             setup_ready;
  logic             setup_fail;
  rp_err_code_e     setup_code;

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

  // no program raises digits yet
  assign raised_o     = '0;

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
  logic [       EW-1:0]         digit_done_q;  // bconv count of the BOP_DIGIT two before
  logic                         digit_any_q;
  logic [       EW-1:0]         digit_last_q;  // bconv count of the last BOP_DIGIT
  logic                         digit_seen_q;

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
  logic              own_copied;
  logic              advance;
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
      KSW_AUTO_NTT, KSW_INTT, KSW_COPY, KSW_LIMB, KSW_ZINTT, KSW_FIX, KSW_FUSED, KSW_OUT: unit = UNIT_LANE;
      default: unit = UNIT_NONE;
    endcase
    // the copies of an evaluation input were emitted with the digits
    if (own_copied) unit = UNIT_NONE;
    emitting = (unit != UNIT_NONE);
  end

  assign fire    = emitting && push_ready_i[unit];
  assign advance = fire || own_copied;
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
  assign own_copied = (state_q == KSW_LIMB) && member_in_digit && eval_input;

  // copies of the own limbs of the group's digits, evaluation input
  logic [LW-1:0] copy_member_q;
  logic [LW-1:0] copy_first_q;  // first prime of the member digit
  logic [LW-1:0] copy_index_q;  // limb of x
  logic [RW-1:0] copy_src_q;
  logic [RW-1:0] copy_dst_q;
  logic [RW-1:0] copy_base_q;  // R + a (l + k) limbs
  logic [EW-1:0] copy_wait_q;
  logic [LW-1:0] copy_left;
  logic [LW-1:0] copy_size;
  logic          copy_member_last;
  logic          copy_last;

  assign copy_left        = job_q.level - copy_first_q;
  assign copy_size        = (copy_left < par.alpha) ? copy_left : par.alpha;
  assign copy_member_last = (copy_index_q + LW'(1)) == (copy_first_q + copy_size);
  assign copy_last        = copy_member_last && ((copy_member_q + LW'(1)) == group_size_q);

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
          if (fire) begin
            if ((member_q + LW'(1)) != group_size_q) begin
              state_q <= KSW_CSR;
            end else begin
              state_q <= eval_input ? KSW_COPY : KSW_LIMB;
            end
          end
        end
        KSW_COPY: begin
          if (fire && copy_last) state_q <= KSW_LIMB;
        end
        KSW_LIMB: begin
          if (advance && (member_q + LW'(1)) == group_size_q) state_q <= KSW_KNOP;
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
          // the next key switch may start with the last micro-operation
          if (done) begin
            state_q <= start_i ? KSW_SETUP : KSW_IDLE;
          end else if (fire && loop_last) begin
            state_q <= KSW_OUT;
          end
        end
        KSW_OUT: begin
          if (done) state_q <= start_i ? KSW_SETUP : KSW_IDLE;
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
      digit_seen_q      <= 1'b0;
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
        copy_member_q <= '0;
        copy_first_q  <= digit_first_q;
        copy_index_q  <= digit_first_q;
        copy_src_q    <= par.row_last + (digit_src_q - par.row_x);
        copy_dst_q    <= par.row_r + (digit_src_q - par.row_x);
        copy_base_q   <= par.row_r;
        copy_wait_q   <= bconv_count_q + EW'(2);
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
          digit_done_q  <= digit_last_q;
          digit_any_q   <= digit_seen_q;
          digit_last_q  <= bconv_count_q + EW'(1);
          digit_seen_q  <= 1'b1;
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
        if (advance) begin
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

      KSW_COPY: begin
        if (fire) begin
          if (!copy_member_last) begin
            copy_index_q <= copy_index_q + LW'(1);
            copy_src_q   <= copy_src_q + par.limb_rows;
            copy_dst_q   <= copy_dst_q + par.limb_rows;
          end else begin
            copy_member_q <= copy_member_q + LW'(1);
            copy_first_q  <= copy_first_q + par.alpha;
            copy_index_q  <= copy_first_q + par.alpha;
            copy_src_q    <= copy_src_q + par.limb_rows;
            copy_dst_q    <= copy_base_q + par.raised_rows + copy_src_q + par.limb_rows - par.row_last;
            copy_base_q   <= copy_base_q + par.raised_rows;
            copy_wait_q   <= copy_wait_q + EW'(2);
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

  rp_cmd_ksw_loop_t loop;

  always_comb begin
    loop                 = '0;
    loop.step            = state_q;
    loop.outer           = outer_q;
    loop.inner           = inner_q;
    loop.inner_rows      = inner_rows_q;
    loop.lane_count      = lane_count_q;
    loop.auto_count      = auto_count_q;
    loop.csr_count       = csr_count_q;
    loop.key_count       = key_count_q;
    loop.slot            = slot_q[7:0];
    loop.digit_first     = digit_first_q;
    loop.digit_size      = digit_size;
    loop.digit_final     = digit_final;
    loop.digit_src       = digit_src_q;
    loop.table_addr      = table_addr_q;
    loop.digit_done      = digit_done_q;
    loop.digit_any       = digit_any_q;
    loop.digit_slot      = digit_index_q[0];
    loop.group_size      = group_size_q;
    loop.group_first     = group_first_one_q;
    loop.member_rows     = member_rows_q;
    loop.member_wait     = member_wait_q;
    loop.member_in_digit = member_in_digit;
    loop.copy_prime      = copy_index_q;
    loop.copy_src        = copy_src_q;
    loop.copy_dst        = copy_dst_q;
    loop.copy_wait       = copy_wait_q;
    loop.prime           = prime_q;
    loop.limb_rows       = limb_rows_q;
    loop.ip_p_last       = ip_p_last_q;
    loop.ip_wait         = ip_wait_q;
    loop.zintt_done      = zintt_done_q;
    loop.ext_done        = ext_done_q;
  end

  rp_cmd_ksw_uop u_uop (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .unit_i  (unit),
      .fire_i  (fire),
      .job_i   (job_q),
      .par_i   (par),
      .loop_i  (loop),
      .hdr_o   (hdr_o),
      .lane_o  (lane_o),
      .bconv_o (bconv_o),
      .csr_o   (csr_o),
      .stream_o(stream_o),
      .auto_o  (auto_o)
  );

  assign busy_o   = (state_q != KSW_IDLE);
  assign fire_o   = fire;
  assign last_o   = done;
  assign unit_o   = unit;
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
  setup_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(setup_ready && setup_fail));
  ready_in_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_ready |-> (state_q == KSW_SETUP));
  stream_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fire && (unit == UNIT_DMA_KEY || unit == UNIT_PRNG)) |->
      (par.events != '0 && hdr_o.wait_unit == UNIT_NONE));
  all_events_waited :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done |-> (key_count_q == par.events));
`endif

endmodule

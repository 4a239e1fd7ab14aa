// =============================================================================
// rp_cmd_program.sv : micro-operation programs of the basis conversions
// =============================================================================

module rp_cmd_program
  import rp_pkg::*;
  import rp_cmd_pkg::*;
  import rp_cmd_step_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  rp_cmd_job_t                  job_i,
    output logic                         busy_o,
    input  logic          [RP_UNITS-1:0] push_ready_i,
    output logic                         fire_o,
    output logic                         last_o,
    output rp_unit_e                     unit_o,
    output rp_uop_hdr_t                  hdr_o,
    output rp_lane_uop_t                 lane_o,
    output rp_bconv_uop_t                bconv_o,
    output rp_csr_uop_t                  csr_o,
    output rp_link_uop_t                 link_o,
    output logic                         finish_o
);

  localparam int unsigned LW = RP_CMD_LEVEL_W;
  localparam int unsigned PRODUCT_W = 2 * LW;
  localparam int unsigned VALUE_SLOTS = 1 << $bits(rp_cmd_value_e);

  // ---------------------------------------------------------------------------
  // Set-up: parameters, row offsets and the table products
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    PROG_IDLE,
    PROG_MULTIPLY,
    PROG_PREPARE,  // partitioned rescale: offsets of the own limbs
    PROG_SETTLE,
    PROG_LOAD,
    PROG_RUN
  } state_e;

  state_e                                       state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // walker fields of the job
  rp_cmd_job_t                                  job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [          LW-1:0]               m_q;
  logic        [          LW-1:0]               lk_q;
  logic        [          LW-1:0]               la_q;
  logic        [          LW-1:0]               b_q;
  logic        [          LW-1:0]               lab_q;
  logic        [          LW-1:0]               result_q;
  logic        [          LW-1:0]               drop_base_q;
  logic        [          LW-1:0]               kept_q;  // m - R, the passes still to come
  logic        [          LW-1:0]               drop_limb_q;
  logic        [          LW-1:0]               result_lift_q;
  logic        [   PRODUCT_W-1:0]               factor_q;
  logic        [          LW-1:0]               multiplier_q;
  logic        [   PRODUCT_W-1:0]               product_q;
  logic        [      VALUES-1:0][RP_ROW_W-1:0] offset_rows_q;
  logic        [RP_TBL_IDX_W-1:0]               words_q;
  logic        [RP_TBL_IDX_W-1:0]               words_sk_q;
  logic        [   RP_ADDR_W-1:0]               addr_sk_q;
  logic        [RP_TBL_IDX_W-1:0]               constant_base_q;

  // passes of a rescale by several primes
  logic        [          LW-1:0]               pass_level_q;
  logic                                         first_pass_q;
  logic                                         final_pass_q;
  logic        [    RP_EVT_W-1:0]               lane_pushed_q;
  logic        [    RP_EVT_W-1:0]               bconv_pushed_q;
  logic        [    RP_EVT_W-1:0]               lane_base_q;
  logic        [    RP_EVT_W-1:0]               lane_next_q;
  logic        [    RP_EVT_W-1:0]               bconv_next_q;
  logic                                         fire;
  logic                                         pass_end;
  logic                                         next_pass;

  // own limbs of a partitioned rescale; on one tile the one-tile values stand
  logic        [          LW-1:0]               own_m_q;      // own primes below m
  logic        [          LW-1:0]               own_r_q;      // own primes below R
  logic        [          LW-1:0]               own_top_q;    // own primes below l - 1
  logic        [          LW-1:0]               r_first_q;    // max(R, first own prime)
  logic                                         owner_q;      // q_m is own
  logic        [          LW-1:0]               lift_base_q;
  logic        [          LW-1:0]               own_kept_q;   // own drop limbs updated by the pass
  logic        [          LW-1:0]               own_drop_q;   // drop limb of q_m
  logic        [          LW-1:0]               exchange_q;   // pass t, the exchange of q_m
  logic        [    RP_ROW_W-1:0]               receive_q;    // receive slot of the pass
  logic        [    RP_EVT_W-1:0]               tx_pushed_q;
  logic        [    RP_EVT_W-1:0]               tx_base_q;
  rp_cmd_pass_t                                 pass;

  // own primes of a share below a bound
  function automatic logic [LW-1:0] own_below(logic [LW-1:0] bound, logic [LW-1:0] first,
                                              logic [LW-1:0] count);
    if (bound <= first) return '0;
    if (bound - first >= count) return count;
    return bound - first;
  endfunction

  // modup multiplies l k for its table words, the int forms l k_a and
  // rescale m (m - 1) for its constant row, once per pass; each runs one bit
  // of the multiplier per cycle
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      logic integer_form;
      logic [LW-1:0] drop;
      integer_form = (job_i.prog == PROG_IMODUP) || (job_i.prog == PROG_ITQSCALE);
      drop = (job_i.prog == PROG_RESCALE && job_i.drop != '0) ? job_i.drop : LW'(1);
      job_q <= job_i;
      m_q <= job_i.level - 1'b1;
      lk_q <= job_i.level + job_i.p_count;
      la_q <= job_i.level + job_i.a_count;
      b_q <= job_i.a_count - 1'b1;
      lab_q <= job_i.level + (job_i.a_count << 1) - 1'b1;
      result_q <= job_i.level - drop;
      kept_q <= drop - LW'(1);
      drop_base_q <= job_i.level - LW'(1) + LW'(job_i.eval);
      pass_level_q <= job_i.level;
      first_pass_q <= 1'b1;
      final_pass_q <= drop == LW'(1);
      factor_q     <= (job_i.prog == PROG_MODUP || integer_form) ? PRODUCT_W'(job_i.level) :
                      PRODUCT_W'(LW'(job_i.level - LW'(1)));
      if (job_i.prog == PROG_MODUP) begin
        multiplier_q <= job_i.p_count;
      end else if (integer_form) begin
        multiplier_q <= job_i.a_count;
      end else begin
        multiplier_q <= (job_i.prog == PROG_RESCALE) ? job_i.level - LW'(2) : '0;
      end
      product_q <= '0;
    end else if (next_pass) begin
      m_q <= m_q - 1'b1;
      kept_q <= kept_q - 1'b1;
      pass_level_q <= pass_level_q - 1'b1;
      first_pass_q <= 1'b0;
      final_pass_q <= kept_q == LW'(1);
      factor_q <= PRODUCT_W'(LW'(m_q - LW'(1)));
      multiplier_q <= m_q - LW'(2);
      product_q <= '0;
    end else if (state_q == PROG_MULTIPLY) begin
      if (multiplier_q[0]) begin
        product_q <= product_q + factor_q;
      end
      factor_q     <= factor_q << 1;
      multiplier_q <= multiplier_q >> 1;
    end
  end

  // limb offsets of the pass, and the wait bases of the pushes before it
  always_ff @(posedge clk_i) begin
    if (state_q == PROG_MULTIPLY) begin
      drop_limb_q   <= drop_base_q + kept_q;
      result_lift_q <= result_q + LW'(job_q.eval);
      lane_base_q   <= lane_pushed_q;
      lane_next_q   <= lane_pushed_q + 1'b1;
      tx_base_q     <= tx_pushed_q;
      own_m_q       <= own_below(m_q, job_q.own_first, job_q.own_count);
      own_r_q       <= own_below(result_q, job_q.own_first, job_q.own_count);
      r_first_q     <= (result_q > job_q.own_first) ? result_q : job_q.own_first;
      owner_q       <= !job_q.part || ((m_q >= job_q.own_first) && (m_q - job_q.own_first < job_q.own_count));
      if (first_pass_q) begin
        own_top_q <= own_below(m_q, job_q.own_first, job_q.own_count);
      end
    end
  end

  // Partitioned rescale: the drop area comes first and the lift area after it
  always_ff @(posedge clk_i) begin
    if (state_q == PROG_PREPARE) begin
      lift_base_q <= LW'(job_q.eval) + own_top_q - own_r_q;
      own_kept_q  <= own_m_q - own_r_q;
      own_drop_q  <= LW'(job_q.eval) + m_q - r_first_q;
    end
  end

  // bconv events before the lifts of the pass, with the NOP of a receiver
  always_ff @(posedge clk_i) begin
    if (state_q == PROG_SETTLE) begin
      bconv_next_q <= bconv_pushed_q + 1'b1 + RP_EVT_W'(value_of(VAL_NOP));
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      exchange_q <= '0;
      receive_q  <= job_i.receive_row;
    end else if (next_pass) begin
      exchange_q <= exchange_q + 1'b1;
      receive_q  <= receive_q + (RP_ROW_W'(job_q.polys) << job_q.log_rows);
    end
  end

  assign pass.owner   = owner_q;
  assign pass.tx_wait   = job_q.part && (tx_base_q != '0);
  assign pass.drop_wait = job_q.part && (own_r_q == '0);

  always_ff @(posedge clk_i) begin
    if (state_q == PROG_SETTLE) begin
      for (int value = 0; value < VALUES; value++) begin
        offset_rows_q[value] <= RP_ROW_W'(value_of(rp_cmd_value_e'(value))) << job_q.log_rows;
      end
      // modup int reads (k_a + 1) l matrix words, the fast floor k_a Q and
      // Shenoy-Kumaresan (Q + 1)(k_a - 1) = k_a Q + k_a - 1 - Q
      words_q <= RP_TBL_IDX_W'(CONV_MAC) + RP_TBL_IDX_W'(product_q) +
                 ((job_q.prog == PROG_IMODUP) ? RP_TBL_IDX_W'(job_q.level) : '0);
      words_sk_q <= RP_TBL_IDX_W'(CONV_MAC) + RP_TBL_IDX_W'(product_q) + RP_TBL_IDX_W'(b_q) -
                    RP_TBL_IDX_W'(job_q.level);
      addr_sk_q <= job_q.addr + RP_ADDR_W'(CONV_SK_WORD * 8);
      constant_base_q <= (job_q.prog == PROG_RESCALE) ?
          RP_TBL_IDX_W'(TBL_RS_QINV) + RP_TBL_IDX_W'(product_q >> 1) : RP_TBL_IDX_W'(TBL_MD_PINV);
    end
  end

  function automatic logic [LW-1:0] value_of(rp_cmd_value_e value);
    unique case (value)
      VAL_ONE:   return LW'(1);
      VAL_TWO:   return LW'(2);
      VAL_THREE: return LW'(3);
      VAL_L:     return job_q.level;
      VAL_K:     return job_q.p_count;
      VAL_M:     return job_q.part ? own_m_q : m_q;
      VAL_LK:    return lk_q;
      VAL_A:     return job_q.a_count;
      VAL_B:     return b_q;
      VAL_LA:    return la_q;
      VAL_LAB:   return lab_q;
      VAL_R:     return job_q.part ? own_r_q : result_q;
      VAL_MR:    return job_q.part ? own_kept_q : kept_q;
      VAL_DB:    return job_q.part ? LW'(job_q.eval) : drop_base_q;
      VAL_MD:    return job_q.part ? own_drop_q : drop_limb_q;
      VAL_RE:    return job_q.part ? lift_base_q + own_r_q : result_lift_q;
      VAL_LB:    return job_q.part ? lift_base_q : LW'(job_q.eval);
      VAL_F:     return job_q.part ? job_q.own_first : '0;
      VAL_RF:    return job_q.part ? r_first_q : result_q;
      VAL_RX:    return exchange_q + LW'(1);
      VAL_OWN:   return LW'(owner_q);
      VAL_SEND:  return LW'(job_q.part && owner_q);
      VAL_NOP:   return LW'(job_q.part && !owner_q && !first_pass_q && own_m_q != '0);
      VAL_LIFT:  return LW'(own_m_q != '0 || !job_q.part);
      default:   return '0;
    endcase
  endfunction

  // The pass bases of the rescale waits are wider than the limb values, and
  // are added when the pass is set up, so a wait stays one adder deep.
  function automatic logic [RP_EVT_W-1:0] wait_value_of(rp_cmd_value_e value);
    unique case (value)
      VAL_LP:  return lane_base_q;
      VAL_LP1: return lane_next_q;
      VAL_BP1: return bconv_next_q;
      VAL_TX:  return tx_base_q;
      default: return RP_EVT_W'(value_of(value));
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Walk over steps, polynomials and limbs
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */  // the lane or bconv operation, as the unit needs
  rp_cmd_step_t                                  step_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [             2:0]               index_q;
  logic         [             2:0]               group_q;  // first step of the group
  logic         [             1:0]               poly_q;
  logic                                          last_poly_q;
  logic         [          LW-1:0]               limb_q;
  logic         [          LW-1:0]               count_q;
  logic         [             3:0][RP_ROW_W-1:0] base_q;  // regions of polynomial poly_q
  logic         [             3:0][RP_ROW_W-1:0] next_q;  // and of poly_q + 1
  logic         [             2:0][RP_ROW_W-1:0] row_q;  // operands a, b, d
  logic         [            15:0]               link_first_q;  // packet of row 0 of the polynomial
  logic         [  RP_PRIME_W-1:0]               prime_q;
  logic         [RP_TBL_IDX_W-1:0]               constant_q;
  logic         [    RP_EVT_W-1:0]               wait_q;

  logic                                          last_limb;
  logic                                          empty;
  logic                                          advance;
  logic                                          group_done;
  logic                                          done;
  logic                                          enter;
  logic                                          next_poly;
  logic         [             2:0]               index_next;
  rp_cmd_step_t                                  step_next;
  logic         [             1:0]               poly_next;
  logic         [             3:0][RP_ROW_W-1:0] region_next;
  logic         [             3:0][RP_ROW_W-1:0] origins;
  logic         [             3:0][RP_ROW_W-1:0] strides;

  // Unit values past UNIT_NONE read a ready of 0, so the index stays in range.
  logic [RP_CMD_UNIT_SLOTS-1:0] ready_slots;

  assign ready_slots = RP_CMD_UNIT_SLOTS'(push_ready_i);

  // A step of count 0 takes a cycle and pushes nothing. One that forms a
  // group of its own ends the group at once, as its count is the same for
  // every polynomial.
  assign empty      = (count_q == '0);
  assign advance    = (state_q == PROG_RUN) && (empty || ready_slots[step_q.unit]);
  assign fire       = advance && !empty;
  assign last_limb  = empty || ((limb_q + 1'b1) == count_q);
  assign group_done = step_q.once || last_poly_q || (empty && group_q == index_q);
  assign next_poly  = step_q.group_end && !group_done;
  assign pass_end   = advance && last_limb && step_q.group_end && group_done && step_q.last;
  assign done       = pass_end && final_pass_q;
  assign next_pass  = pass_end && !final_pass_q;
  assign enter      = (state_q == PROG_LOAD) || (advance && last_limb && !pass_end);

  assign origins = {receive_q, job_q.origin[OPD_D], job_q.origin[OPD_B], job_q.origin[OPD_A]};
  assign strides = {job_q.row_step, job_q.stride[OPD_D], job_q.stride[OPD_B], job_q.stride[OPD_A]};

  // the step entered next, its polynomial and the region rows of that polynomial
  always_comb begin
    if (state_q == PROG_LOAD) begin
      index_next  = '0;
      poly_next   = '0;
      region_next = origins;
    end else if (!step_q.group_end) begin
      index_next  = index_q + 3'd1;
      poly_next   = poly_q;
      region_next = base_q;
    end else if (next_poly) begin
      index_next  = group_q;
      poly_next   = poly_q + 2'd1;
      region_next = next_q;
    end else begin
      index_next  = index_q + 3'd1;
      poly_next   = '0;
      region_next = origins;
    end
    step_next = step_of(job_q.prog, job_q.eval, first_pass_q, final_pass_q, pass, index_next);
  end

  /* verilator lint_off UNUSEDSIGNAL */  // walk is taken limb by limb
  function automatic logic [RP_ROW_W-1:0] first_row(rp_cmd_operand_t operand,
                                                    logic [3:0][RP_ROW_W-1:0] region,
                                                    logic [VALUES-1:0][RP_ROW_W-1:0] offset_rows);
    logic [VALUE_SLOTS-1:0][RP_ROW_W-1:0] offset_slots;
    // offsets past the last value read 0, so the index stays in range
    offset_slots = '0;
    offset_slots[VALUES-1:0] = offset_rows;
    if (operand.region == REG_NONE) return '0;
    return region[operand.region[1:0]] + offset_slots[operand.offset];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PROG_IDLE;
    end else begin
      unique case (state_q)
        PROG_IDLE: begin
          if (start_i) begin
            state_q <= PROG_MULTIPLY;
          end
        end
        PROG_MULTIPLY: begin
          if (multiplier_q == '0) begin
            state_q <= job_q.part ? PROG_PREPARE : PROG_SETTLE;
          end
        end
        PROG_PREPARE: begin
          state_q <= PROG_SETTLE;
        end
        PROG_SETTLE: begin
          state_q <= PROG_LOAD;
        end
        PROG_LOAD: begin
          state_q <= PROG_RUN;
        end
        PROG_RUN: begin
          if (done) begin
            state_q <= start_i ? PROG_MULTIPLY : PROG_IDLE;
          end else if (next_pass) begin
            state_q <= PROG_MULTIPLY;
          end
        end
        default: state_q <= PROG_IDLE;
      endcase
    end
  end

  // The walk's control state is reset, so that no unit is named before the
  // first program loads. The netlist otherwise decodes the push of an unknown
  // unit and leaves the lane, bconv and auto queues unknown from reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q      <= no_step();
      index_q     <= '0;
      group_q     <= '0;
      poly_q      <= '0;
      last_poly_q <= 1'b0;
      limb_q      <= '0;
      count_q     <= '0;
    end else if (enter) begin
      step_q      <= step_next;
      index_q     <= index_next;
      poly_q      <= poly_next;
      last_poly_q <= (poly_next + 2'd1) == job_q.polys;
      limb_q      <= '0;
      count_q     <= value_of(step_next.count);
      if (state_q == PROG_LOAD || (step_q.group_end && !next_poly)) begin
        group_q <= index_next;
      end
    end else if (fire) begin
      limb_q <= limb_q + 1'b1;
    end
  end

  // pushes of the program, for the waits of later passes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_pushed_q  <= '0;
      bconv_pushed_q <= '0;
      tx_pushed_q    <= '0;
    end else if (start_i) begin
      lane_pushed_q  <= '0;
      bconv_pushed_q <= '0;
      tx_pushed_q    <= '0;
    end else if (fire) begin
      lane_pushed_q  <= lane_pushed_q + RP_EVT_W'(step_q.unit == UNIT_LANE);
      bconv_pushed_q <= bconv_pushed_q + RP_EVT_W'(step_q.unit == UNIT_BCONV);
      tx_pushed_q    <= tx_pushed_q + RP_EVT_W'(step_q.unit == UNIT_LINK_TX);
    end
  end

  // operand rows, prime, constant and wait of the step
  always_ff @(posedge clk_i) begin
    if (enter) begin
      logic [RP_EVT_W-1:0] wait_base;
      logic [LW-1:0] wait_step;
      logic [LW-1:0] first_limb;
      wait_base  = wait_value_of(step_next.wait_base);
      wait_step  = value_of(step_next.wait_step);
      first_limb = value_of(step_next.first_limb);

      row_q[0] <= first_row(step_next.a, region_next, offset_rows_q);
      link_first_q <= 16'(poly_next) << job_q.log_rows;
      row_q[1] <= first_row(step_next.b, region_next, offset_rows_q);
      row_q[2] <= first_row(step_next.d, region_next, offset_rows_q);
      constant_q <= constant_base_q + RP_TBL_IDX_W'(first_limb);
      wait_q     <= wait_base + ((poly_next == 2'd0) ? '0 :
                                 (RP_EVT_W'(wait_step) << (poly_next == 2'd2)));
      unique case (step_next.prime)
        PRIME_Q: prime_q <= RP_PRIME_W'(job_q.q_count);
        PRIME_M: prime_q <= RP_PRIME_W'(m_q);
        PRIME_A: prime_q <= RP_PRIME_W'(job_q.q_count + job_q.p_count);
        default: prime_q <= RP_PRIME_W'(first_limb);
      endcase

      // region rows advance with the polynomial
      if (state_q == PROG_LOAD || (step_q.group_end && !next_poly)) begin
        base_q <= region_next;
        for (int region = 0; region < 4; region++) begin
          next_q[region] <= region_next[region] + strides[region];
        end
      end else if (next_poly) begin
        base_q <= next_q;
        for (int region = 0; region < 4; region++) begin
          next_q[region] <= next_q[region] + strides[region];
        end
      end
    end else if (fire) begin
      prime_q    <= prime_q + 1'b1;
      constant_q <= constant_q + 1'b1;
      if (step_q.a.walk) row_q[0] <= row_q[0] + job_q.row_step;
      if (step_q.b.walk) row_q[1] <= row_q[1] + job_q.row_step;
      if (step_q.d.walk) row_q[2] <= row_q[2] + job_q.row_step;
    end
  end

  // ---------------------------------------------------------------------------
  // Micro-operation
  // ---------------------------------------------------------------------------

  always_comb begin
    hdr_o            = '0;
    hdr_o.ctx        = job_q.ctx;
    hdr_o.skip       = 1'b0;
    hdr_o.wait_unit  = UNIT_NONE;
    hdr_o.wait_count = '0;
    // A wait on a count of 0 is met from the start and is left out; only
    // the steps of a partitioned rescale have one.
    if (step_q.wait_unit != UNIT_NONE && (step_q.wait_each || limb_q == '0) && wait_q != '0) begin
      hdr_o.wait_unit  = step_q.wait_unit;
      hdr_o.wait_count = wait_q;
    end

    lane_o          = '0;
    lane_o.hdr      = hdr_o;
    lane_o.op       = step_q.lane_op;
    lane_o.set      = job_q.set;
    lane_o.prime    = prime_q;
    lane_o.log_n    = job_q.log_n;
    lane_o.src_a    = row_q[0];
    lane_o.src_b    = row_q[1];
    lane_o.src_c    = '0;
    lane_o.dst      = row_q[2];
    lane_o.lookup   = step_q.lookup;
    lane_o.constant = step_q.lookup ? 64'(constant_q) : '0;

    bconv_o         = '0;
    bconv_o.hdr     = hdr_o;
    bconv_o.op      = step_q.bconv_op;
    bconv_o.set     = job_q.set;
    bconv_o.log_n   = job_q.log_n;
    bconv_o.level   = (RP_PRIME_W + 1)'(pass_level_q);
    bconv_o.p_count = (RP_PRIME_W + 1)'(job_q.p_count);
    bconv_o.q_count = (RP_PRIME_W + 1)'(job_q.q_count);
    bconv_o.a_count = (RP_PRIME_W + 1)'(job_q.a_count);
    bconv_o.lift_e  = job_q.lift_e;
    bconv_o.slot    = {7'd0, step_q.bconv_op == BOP_ISK};
    bconv_o.src_row = row_q[0];
    bconv_o.aux_row = row_q[1];
    bconv_o.dst_row = row_q[2];
    if (step_q.bconv_op == BOP_LIFT && job_q.part) begin
      bconv_o.tgt_first = (RP_PRIME_W + 1)'(job_q.own_first);
      bconv_o.tgt_count = (RP_PRIME_W + 1)'(own_m_q);
    end

    link_o         = '0;
    link_o.hdr     = hdr_o;
    link_o.xchg    = RP_XCHG_W'(exchange_q);
    link_o.bcast   = 1'b1;
    link_o.first   = link_first_q;
    link_o.packets = 16'(1) << job_q.log_rows;
    link_o.src_row = row_q[0];

    csr_o           = '0;
    csr_o.hdr       = hdr_o;
    csr_o.op        = CSR_CONV;
    csr_o.set       = job_q.set;
    csr_o.addr      = step_q.table_sk ? addr_sk_q : job_q.addr;
    csr_o.words     = step_q.table_sk ? words_sk_q : words_q;
    csr_o.slot      = step_q.table_sk;
  end

  assign busy_o   = (state_q != PROG_IDLE);
  assign fire_o   = fire;
  assign last_o   = done;
  assign finish_o = done && !fire;
  assign unit_o = step_q.unit;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  start_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (state_q == PROG_IDLE || done));
  program_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (job_i.prog != PROG_NONE && job_i.polys != '0 && job_i.level != '0));
  run_units :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PROG_RUN) |-> (step_q.unit inside {UNIT_LANE, UNIT_BCONV, UNIT_CSR, UNIT_LINK_TX}));
  limbs_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PROG_RUN) |-> (limb_q < count_q || (empty && limb_q == '0)));
  one_tile_sends_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fire && !job_q.part) |-> (step_q.unit != UNIT_LINK_TX));
  part_is_rescale :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (start_i && job_i.part) |-> (job_i.prog == PROG_RESCALE));
  own_lift_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PROG_SETTLE && job_q.part) |->
      (32'(lift_base_q) + 32'(own_m_q) <= 32'(job_q.share_level) + 32'(job_q.drop) - 1 + 32'(job_q.eval)));
  // k_a = 1 is refused by basis and k_a = 0 by the checks
  integer_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (start_i && job_i.prog inside {PROG_IMODUP, PROG_ITQSCALE}) |-> (job_i.a_count >= LW'(2)));
  integer_scale_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (start_i && job_i.prog == PROG_ITQSCALE) |-> (job_i.level == job_i.q_count));
  second_table_of_tqscale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PROG_RUN && step_q.table_sk) |-> (job_q.prog == PROG_ITQSCALE && step_q.unit == UNIT_CSR));
  short_multiply :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PROG_MULTIPLY) |-> ##[0:LW] (state_q != PROG_MULTIPLY));
`endif

endmodule

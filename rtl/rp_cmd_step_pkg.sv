// =============================================================================
// rp_cmd_step_pkg.sv : step tables of the conversion programs
// =============================================================================

package rp_cmd_step_pkg;

  import rp_pkg::*;
  import rp_cmd_pkg::*;

  // ---------------------------------------------------------------------------
  // Step table
  // ---------------------------------------------------------------------------

  // row regions, in the job's operand slots
  typedef enum logic [2:0] {
    REG_SRC  = 3'd0,
    REG_SCR  = 3'd1,
    REG_DST  = 3'd2,
    REG_RCV  = 3'd3,   // rescale: the receive slot of the pass, one limb per polynomial
    REG_NONE = 3'd4
  } rp_cmd_region_e;

  // small values: limb offsets, limb counts, wait bases and increments
  typedef enum logic [4:0] {
    VAL_ZERO  = 5'd0,
    VAL_ONE   = 5'd1,
    VAL_TWO   = 5'd2,
    VAL_L     = 5'd3,   // level
    VAL_K     = 5'd4,   // P primes of the set
    VAL_M     = 5'd5,   // level - 1, one less per rescale pass
    VAL_LK    = 5'd6,   // level + P primes
    VAL_THREE = 5'd7,
    VAL_A     = 5'd8,   // auxiliary primes k_a
    VAL_B     = 5'd9,   // k_a - 1, the primes of B
    VAL_LA    = 5'd10,  // level + k_a
    VAL_LAB   = 5'd11,  // level + 2 k_a - 1
    VAL_R     = 5'd12,  // rescale: result level l - d
    VAL_MR    = 5'd13,  // rescale: m - R, the kept dropped limbs of the pass
    VAL_DB    = 5'd14,  // rescale: first drop limb of the scratch, l - 1 + eval
    VAL_MD    = 5'd15,  // rescale: drop limb holding limb m, DB + m - R
    VAL_RE    = 5'd16,  // rescale: lift of limb R, R + eval
    VAL_LP    = 5'd17,  // rescale waits: lane pushes before the pass
    VAL_LP1   = 5'd18,  // rescale waits: lane pushes before the pass, plus one
    VAL_BP1   = 5'd19,  // rescale waits: bconv pushes before the pass, plus one
    VAL_LB    = 5'd20,  // rescale: first limb of the lift area
    VAL_F     = 5'd21,  // rescale: first own Q prime, 0 on one tile
    VAL_RF    = 5'd22,  // rescale: first own prime at or above R
    VAL_TX    = 5'd23,  // rescale waits: sends before the pass
    VAL_RX    = 5'd24,  // rescale waits: exchanges up to this pass, t + 1
    VAL_OWN   = 5'd25,  // rescale: 1 on the tile that holds q_m
    VAL_SEND  = 5'd26,  // rescale: 1 on the tile that sends limb m
    VAL_NOP   = 5'd27,  // rescale: 1 where the lift needs a second wait
    VAL_LIFT  = 5'd28   // rescale: 1 with an own target below m
  } rp_cmd_value_e;

  localparam int unsigned VALUES = 29;

  // role of this tile in a rescale pass
  typedef struct packed {
    logic owner;      // holds q_m; always on one tile
    logic tx_wait;    // a send of an earlier pass may still read scratch limb 0
    logic drop_wait;  // no own limb below R, so a drop SMUL is the first lane step after the lift
  } rp_cmd_pass_t;

  typedef enum logic [1:0] {
    PRIME_ZERO = 2'd0,
    PRIME_Q    = 2'd1,   // first P prime
    PRIME_M    = 2'd2,
    PRIME_A    = 2'd3    // first auxiliary prime
  } rp_cmd_prime_e;

  typedef struct packed {
    rp_cmd_region_e region;
    rp_cmd_value_e  offset;   // limbs from the region's polynomial
    logic    walk;     // one limb further per micro-operation
  } rp_cmd_operand_t;

  typedef struct packed {
    rp_unit_e        unit;
    rp_lane_op_e     lane_op;
    rp_bconv_op_e    bconv_op;
    rp_cmd_value_e   count;       // micro-operations per polynomial
    rp_cmd_operand_t a;
    rp_cmd_operand_t b;
    rp_cmd_operand_t d;
    rp_cmd_prime_e   prime;
    rp_cmd_value_e   first_limb;  // prime and constant index of the first micro-operation
    rp_unit_e        wait_unit;
    rp_cmd_value_e   wait_base;   // wait of polynomial p: base + p * step
    rp_cmd_value_e   wait_step;
    logic            wait_each;   // every micro-operation of the polynomial waits, not the first
    logic            lookup;
    logic            table_sk;    // CSR_CONV of the Shenoy-Kumaresan part, slot 1
    logic            group_end;   // the polynomial loop closes after this step
    logic            once;        // the group runs once, not per polynomial
    logic            last;
  } rp_cmd_step_t;

  localparam rp_cmd_operand_t NO_OPERAND = '{region: REG_NONE, offset: VAL_ZERO, walk: 1'b0};

  // an operand one limb further per micro-operation
  function automatic rp_cmd_operand_t walk(rp_cmd_region_e region, rp_cmd_value_e offset);
    rp_cmd_operand_t operand;
    operand.region = region;
    operand.offset = offset;
    operand.walk   = 1'b1;
    return operand;
  endfunction

  // an operand fixed for the polynomial
  function automatic rp_cmd_operand_t at(rp_cmd_region_e region, rp_cmd_value_e offset);
    rp_cmd_operand_t operand;
    operand      = walk(region, offset);
    operand.walk = 1'b0;
    return operand;
  endfunction

  // the step held while no program runs
  function automatic rp_cmd_step_t no_step();
    rp_cmd_step_t step;
    step           = '0;
    step.unit      = UNIT_NONE;
    step.a         = NO_OPERAND;
    step.b         = NO_OPERAND;
    step.d         = NO_OPERAND;
    step.wait_unit = UNIT_NONE;
    return step;
  endfunction

  function automatic rp_cmd_step_t lane(rp_lane_op_e op, rp_cmd_value_e count,
                                        rp_cmd_prime_e prime);
    rp_cmd_step_t step;
    step           = '0;
    step.unit      = UNIT_LANE;
    step.lane_op   = op;
    step.count     = count;
    step.a         = NO_OPERAND;
    step.b         = NO_OPERAND;
    step.d         = NO_OPERAND;
    step.prime     = prime;
    step.wait_unit = UNIT_NONE;
    step.group_end = 1'b1;
    return step;
  endfunction

  function automatic rp_cmd_step_t bconv(rp_bconv_op_e op);
    rp_cmd_step_t step;
    step           = '0;
    step.unit      = UNIT_BCONV;
    step.bconv_op  = op;
    step.count     = VAL_ONE;
    step.a         = NO_OPERAND;
    step.b         = NO_OPERAND;
    step.d         = NO_OPERAND;
    step.wait_unit = UNIT_NONE;
    step.group_end = 1'b1;
    return step;
  endfunction

  // rescale: send limb m of one polynomial as its packets of the pass
  function automatic rp_cmd_step_t send(rp_cmd_operand_t source);
    rp_cmd_step_t step;
    step       = bconv(BOP_NOP);
    step.unit  = UNIT_LINK_TX;
    step.count = VAL_SEND;
    step.a     = source;
    return step;
  endfunction

  function automatic rp_cmd_step_t waits(rp_cmd_step_t step, rp_unit_e unit, rp_cmd_value_e base,
                                         rp_cmd_value_e increment, logic each);
    rp_cmd_step_t result;
    result           = step;
    result.wait_unit = unit;
    result.wait_base = base;
    result.wait_step = increment;
    result.wait_each = each;
    return result;
  endfunction

  // (src - scratch) times a table constant, into dst
  function automatic rp_cmd_step_t smul(rp_cmd_value_e count, rp_cmd_value_e scratch_offset);
    rp_cmd_step_t step;
    step        = lane(LOP_SMUL, count, PRIME_ZERO);
    step.a      = walk(REG_SRC, VAL_ZERO);
    step.b      = walk(REG_SCR, scratch_offset);
    step.d      = walk(REG_DST, VAL_ZERO);
    step.lookup = 1'b1;
    return step;
  endfunction

  function automatic rp_cmd_step_t copy();
    rp_cmd_step_t step;
    step   = lane(LOP_COPY, VAL_L, PRIME_ZERO);
    step.a = walk(REG_SRC, VAL_ZERO);
    step.d = walk(REG_DST, VAL_ZERO);
    return step;
  endfunction

  function automatic rp_cmd_step_t conv_table(logic sk);
    rp_cmd_step_t step;
    step          = bconv(BOP_NOP);
    step.unit     = UNIT_CSR;
    step.once     = 1'b1;
    step.table_sk = sk;
    return step;
  endfunction

  // modup and modup int differ in the extension pass and the extension limbs
  function automatic rp_cmd_step_t modup_step(logic integer_form, logic eval, logic [2:0] index);
    rp_cmd_step_t step;
    rp_bconv_op_e extend;
    extend = integer_form ? BOP_ILIFT : BOP_EXT_QP;
    unique case (index)
      3'd0: begin
        step = conv_table(1'b0);
      end
      3'd1: begin
        step      = waits(bconv(BOP_NOP), UNIT_CSR, VAL_ONE, VAL_ZERO, 1'b0);
        step.once = 1'b1;
      end
      3'd2: begin
        if (eval) begin
          step   = lane(LOP_INTT, VAL_L, PRIME_ZERO);
          step.a = walk(REG_SRC, VAL_ZERO);
          step.d = walk(REG_SCR, VAL_ZERO);
        end else begin
          step = copy();
        end
      end
      3'd3: begin
        if (eval) begin
          step = copy();
        end else begin
          step      = bconv(extend);
          step.a    = at(REG_SRC, VAL_ZERO);
          step.d    = at(REG_DST, VAL_L);
          step.last = 1'b1;
        end
      end
      3'd4: begin
        step   = waits(bconv(extend), UNIT_LANE, VAL_L, VAL_L, 1'b0);
        step.a = at(REG_SCR, VAL_ZERO);
        step.d = at(REG_DST, VAL_L);
      end
      default: begin
        if (integer_form) begin
          step = waits(lane(LOP_NTT, VAL_A, PRIME_A), UNIT_BCONV, VAL_TWO, VAL_ONE, 1'b1);
        end else begin
          step = waits(lane(LOP_NTT, VAL_K, PRIME_Q), UNIT_BCONV, VAL_TWO, VAL_ONE, 1'b1);
        end
        step.a    = walk(REG_DST, VAL_L);
        step.d    = walk(REG_DST, VAL_L);
        step.last = 1'b1;
      end
    endcase
    return step;
  endfunction

  function automatic rp_cmd_step_t moddown_step(logic eval, logic [2:0] index);
    rp_cmd_step_t step;
    if (eval) begin
      unique case (index)
        3'd0: begin
          step   = lane(LOP_INTT, VAL_K, PRIME_Q);
          step.a = walk(REG_SRC, VAL_L);
          step.d = walk(REG_SCR, VAL_ZERO);
        end
        3'd1: begin
          step   = waits(bconv(BOP_EXT_PQ), UNIT_LANE, VAL_K, VAL_K, 1'b0);
          step.a = at(REG_SCR, VAL_ZERO);
          step.d = at(REG_SCR, VAL_K);
        end
        3'd2: begin
          step = waits(lane(LOP_NTT, VAL_L, PRIME_ZERO), UNIT_BCONV, VAL_ONE, VAL_ONE, 1'b0);
          step.a = walk(REG_SCR, VAL_K);
          step.d = walk(REG_SCR, VAL_K);
          step.group_end = 1'b0;
        end
        default: begin
          step      = smul(VAL_L, VAL_K);
          step.last = 1'b1;
        end
      endcase
    end else begin
      unique case (index)
        3'd0: begin
          step   = bconv(BOP_EXT_PQ);
          step.a = at(REG_SRC, VAL_L);
          step.d = at(REG_SCR, VAL_ZERO);
        end
        default: begin
          step      = waits(smul(VAL_L, VAL_ZERO), UNIT_BCONV, VAL_ONE, VAL_ONE, 1'b0);
          step.last = 1'b1;
        end
      endcase
    end
    return step;
  endfunction

  // Pass t of a rescale by d primes drops limb m = l - 1 - t. Limbs below R
  // go to dst and limbs R to m - 1 to the drop area of the scratch, which
  // later passes read and update in place. On a partitioned set the tile that
  // holds q_m sends it, the others lift from their receive slot, and every
  // count is taken over own primes; steps of count 0 push nothing.
  function automatic rp_cmd_step_t rescale_step(logic eval, logic first, logic final_pass,
                                                rp_cmd_pass_t pass, logic [2:0] index);
    rp_cmd_step_t    step;
    rp_cmd_operand_t dropped;
    rp_cmd_operand_t lifted;
    rp_cmd_step_t    lift;
    rp_cmd_step_t    nop;
    dropped = first ? at(REG_SRC, VAL_M) : at(REG_SCR, VAL_MD);
    lifted  = !pass.owner ? at(REG_RCV, VAL_ZERO) : (eval ? at(REG_SCR, VAL_ZERO) : dropped);

    lift       = bconv(BOP_LIFT);
    lift.count = VAL_LIFT;
    lift.a     = lifted;
    lift.d     = at(REG_SCR, VAL_LB);
    if (pass.owner && eval) begin
      lift = waits(lift, UNIT_LANE, VAL_LP1, VAL_ONE, 1'b0);
    end else if (!pass.owner && first) begin
      lift = waits(lift, UNIT_LINK_RX, VAL_RX, VAL_ZERO, 1'b0);
    end else if (!first) begin
      // the lift area is still read by the previous pass
      lift = waits(lift, UNIT_LANE, VAL_LP, VAL_ZERO, 1'b0);
    end

    nop       = waits(bconv(BOP_NOP), UNIT_LINK_RX, VAL_RX, VAL_ZERO, 1'b0);
    nop.count = VAL_NOP;
    nop.once  = 1'b1;

    if (eval) begin
      unique case (index)
        3'd0: begin
          step   = lane(LOP_INTT, VAL_OWN, PRIME_M);
          step.a = dropped;
          step.d = at(REG_SCR, VAL_ZERO);
          if (pass.tx_wait) step = waits(step, UNIT_LINK_TX, VAL_TX, VAL_ZERO, 1'b0);
        end
        3'd1: begin
          step = waits(send(at(REG_SCR, VAL_ZERO)), UNIT_LANE, VAL_LP1, VAL_ONE, 1'b0);
        end
        3'd2: begin
          step = nop;
        end
        3'd3: begin
          step = lift;
        end
        3'd4: begin
          step = waits(lane(LOP_NTT, VAL_M, PRIME_ZERO), UNIT_BCONV, VAL_BP1, VAL_ONE, 1'b0);
          step.a = walk(REG_SCR, VAL_LB);
          step.d = walk(REG_SCR, VAL_LB);
          step.first_limb = VAL_F;
          step.group_end = 1'b0;
        end
        3'd5: begin
          step           = result_smul(first, VAL_LB);
          step.group_end = final_pass;
          step.last      = final_pass;
        end
        default: begin
          step      = drop_smul(first);
          step.last = 1'b1;
        end
      endcase
    end else begin
      unique case (index)
        3'd0: begin
          step = send(dropped);
          if (!first) step = waits(step, UNIT_LANE, VAL_LP, VAL_ZERO, 1'b0);
        end
        3'd1: begin
          step = nop;
        end
        3'd2: begin
          step = lift;
        end
        3'd3: begin
          step      = waits(result_smul(first, VAL_LB), UNIT_BCONV, VAL_BP1, VAL_ONE, 1'b0);
          step.last = final_pass;
        end
        default: begin
          step      = drop_smul(first);
          step.last = 1'b1;
          if (pass.drop_wait) step = waits(step, UNIT_BCONV, VAL_BP1, VAL_ONE, 1'b0);
        end
      endcase
    end
    return step;
  endfunction

  // rescale: the result limbs, in place in dst after the first pass
  function automatic rp_cmd_step_t result_smul(logic first, rp_cmd_value_e lift_offset);
    rp_cmd_step_t step;
    step            = smul(VAL_R, lift_offset);
    step.a          = first ? walk(REG_SRC, VAL_ZERO) : walk(REG_DST, VAL_ZERO);
    step.first_limb = VAL_F;
    return step;
  endfunction

  // rescale: the limbs that later passes drop, in place in the drop area
  function automatic rp_cmd_step_t drop_smul(logic first);
    rp_cmd_step_t step;
    step            = smul(VAL_MR, VAL_RE);
    step.a          = first ? walk(REG_SRC, VAL_R) : walk(REG_SCR, VAL_DB);
    step.d          = walk(REG_SCR, VAL_DB);
    step.first_limb = VAL_RF;
    return step;
  endfunction

  // tqscale has l = Q
  function automatic rp_cmd_step_t tqscale_step(logic eval, logic [2:0] index);
    rp_cmd_step_t step;
    if (eval) begin
      unique case (index)
        3'd0: begin
          step   = lane(LOP_INTT, VAL_LK, PRIME_ZERO);
          step.a = walk(REG_SRC, VAL_ZERO);
          step.d = walk(REG_SCR, VAL_ZERO);
        end
        3'd1: begin
          step           = waits(bconv(BOP_TQ), UNIT_LANE, VAL_LK, VAL_LK, 1'b0);
          step.a         = at(REG_SCR, VAL_ZERO);
          step.b         = at(REG_SCR, VAL_L);
          step.d         = at(REG_SCR, VAL_LK);
          step.group_end = 1'b0;
        end
        3'd2: begin
          step   = waits(bconv(BOP_EXT_PQ), UNIT_BCONV, VAL_ONE, VAL_TWO, 1'b0);
          step.a = at(REG_SCR, VAL_LK);
          step.d = at(REG_DST, VAL_ZERO);
        end
        default: begin
          step      = waits(lane(LOP_NTT, VAL_L, PRIME_ZERO), UNIT_BCONV, VAL_TWO, VAL_TWO, 1'b0);
          step.a    = walk(REG_DST, VAL_ZERO);
          step.d    = walk(REG_DST, VAL_ZERO);
          step.last = 1'b1;
        end
      endcase
    end else begin
      unique case (index)
        3'd0: begin
          step           = bconv(BOP_TQ);
          step.a         = at(REG_SRC, VAL_ZERO);
          step.b         = at(REG_SRC, VAL_L);
          step.d         = at(REG_SCR, VAL_ZERO);
          step.group_end = 1'b0;
        end
        default: begin
          step      = waits(bconv(BOP_EXT_PQ), UNIT_BCONV, VAL_ONE, VAL_TWO, 1'b0);
          step.a    = at(REG_SCR, VAL_ZERO);
          step.d    = at(REG_DST, VAL_ZERO);
          step.last = 1'b1;
        end
      endcase
    end
    return step;
  endfunction

  // tqscale int has l = Q. The fast floor writes k_a limbs of scratch, whose
  // last is the m_sk limb that Shenoy-Kumaresan reads as aux.
  function automatic rp_cmd_step_t itqscale_step(logic eval, logic [2:0] index);
    rp_cmd_step_t step;
    if (index == 3'd0 || index == 3'd1) begin
      step = conv_table(index[0]);
    end else if (index == 3'd2) begin
      step      = waits(bconv(BOP_NOP), UNIT_CSR, VAL_TWO, VAL_ZERO, 1'b0);
      step.once = 1'b1;
    end else if (eval) begin
      unique case (index)
        3'd3: begin
          step           = lane(LOP_INTT, VAL_L, PRIME_ZERO);
          step.a         = walk(REG_SRC, VAL_ZERO);
          step.d         = walk(REG_SCR, VAL_ZERO);
          step.group_end = 1'b0;
        end
        3'd4: begin
          step   = lane(LOP_INTT, VAL_A, PRIME_A);
          step.a = walk(REG_SRC, VAL_L);
          step.d = walk(REG_SCR, VAL_L);
        end
        3'd5: begin
          step           = waits(bconv(BOP_IFLOOR), UNIT_LANE, VAL_LA, VAL_LA, 1'b0);
          step.a         = at(REG_SCR, VAL_ZERO);
          step.b         = at(REG_SCR, VAL_L);
          step.d         = at(REG_SCR, VAL_LA);
          step.group_end = 1'b0;
        end
        3'd6: begin
          step   = waits(bconv(BOP_ISK), UNIT_BCONV, VAL_TWO, VAL_TWO, 1'b0);
          step.a = at(REG_SCR, VAL_LA);
          step.b = at(REG_SCR, VAL_LAB);
          step.d = at(REG_DST, VAL_ZERO);
        end
        default: begin
          step      = waits(lane(LOP_NTT, VAL_L, PRIME_ZERO), UNIT_BCONV, VAL_THREE, VAL_TWO, 1'b0);
          step.a    = walk(REG_DST, VAL_ZERO);
          step.d    = walk(REG_DST, VAL_ZERO);
          step.last = 1'b1;
        end
      endcase
    end else begin
      unique case (index)
        3'd3: begin
          step           = bconv(BOP_IFLOOR);
          step.a         = at(REG_SRC, VAL_ZERO);
          step.b         = at(REG_SRC, VAL_L);
          step.d         = at(REG_SCR, VAL_ZERO);
          step.group_end = 1'b0;
        end
        default: begin
          step      = waits(bconv(BOP_ISK), UNIT_BCONV, VAL_TWO, VAL_TWO, 1'b0);
          step.a    = at(REG_SCR, VAL_ZERO);
          step.b    = at(REG_SCR, VAL_B);
          step.d    = at(REG_DST, VAL_ZERO);
          step.last = 1'b1;
        end
      endcase
    end
    return step;
  endfunction

  function automatic rp_cmd_step_t step_of(rp_cmd_prog_e prog, logic eval, logic first,
                                           logic final_pass, rp_cmd_pass_t pass, logic [2:0] index);
    unique case (prog)
      PROG_MODUP:    return modup_step(1'b0, eval, index);
      PROG_IMODUP:   return modup_step(1'b1, eval, index);
      PROG_MODDOWN:  return moddown_step(eval, index);
      PROG_RESCALE:  return rescale_step(eval, first, final_pass, pass, index);
      PROG_ITQSCALE: return itqscale_step(eval, index);
      default:       return tqscale_step(eval, index);
    endcase
  endfunction

endpackage

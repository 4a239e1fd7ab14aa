// =============================================================================
// rp_scale.sv : basis conversion front end and constant stores
// =============================================================================

module rp_scale #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL
) (
    input  logic                                                         clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rp_pkg::rp_const_wr_t                                         const_wr_i,
    input  logic                                                         uop_valid_i,
    input  rp_pkg::rp_bconv_uop_t                                        uop_i,
    output logic                                                         uop_ready_o,
    output rp_pkg::rp_done_t                                             done_o,
    output rp_pkg::rp_err_t                                              err_o,
    output rp_pkg::rp_credit_t                                           credit_o,
    output logic                                                         pass_valid_o,
    output rp_bconv_pkg::rp_bconv_pass_t                                 pass_o,
    input  logic                                                         pass_ready_i,
    input  rp_bconv_pkg::rp_bconv_const_req_t                            src_const_req_i,
    output rp_bconv_pkg::rp_bconv_src_const_t                            src_const_o,
    input  rp_bconv_pkg::rp_bconv_const_req_t                            dst_const_req_i,
    output rp_bconv_pkg::rp_bconv_dst_const_t                            dst_const_o,
    input  rp_bconv_pkg::rp_bconv_const_req_t                            mac_const_req_i,
    output logic                              [                    63:0] mac_const_o,
    input  rp_pkg::rp_done_t                                             bconv_done_i,
    input  rp_pkg::rp_err_t                                              bconv_err_i,
    input  logic                                                         lookup_valid_i,
    input  logic                              [    rp_pkg::RP_SET_W-1:0] lookup_set_i,
    input  logic                              [rp_pkg::RP_TBL_IDX_W-1:0] lookup_index_i,
    output logic                              [                    63:0] lookup_data_o
);

  import rp_pkg::*;
  import rp_bconv_pkg::*;
  import rp_scale_pkg::*;

  localparam int unsigned IDX_W = RP_BCONV_IDX_W;

  // ---------------------------------------------------------------------------
  // Micro-operation to pass
  // ---------------------------------------------------------------------------

  // Micro-operations complete in the order they are taken. Those without a
  // pass wait in the order queue behind the passes ahead of them.
  typedef struct packed {
    logic                pass;
    logic                credit;
    logic [RP_CTX_W-1:0] ctx;
    logic [RP_PRIME_W:0] count;
  } order_t;

  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);

  logic                               offer_q;
  rp_bconv_pass_t                     pass_q;
  rp_bconv_pass_t                     pass_next;
  rp_scale_sel_t  [              1:0] sel_q;
  rp_scale_sel_t                      sel_next;
  logic           [              1:0] tag_busy_q;
  logic                               next_tag_q;
  logic                               oldest_tag_q;
  logic           [              1:0] done_pending_q;
  rp_done_t                           done_q;
  rp_err_t                            err_q;
  rp_credit_t                         credit_q;
  logic                               take;
  logic                               no_pass;
  logic                               lift_range;
  logic                               bypass;
  order_t                             order_in;
  order_t                             order_head;
  logic                               order_ready;
  logic                               order_valid;
  logic                               order_pop;
  logic           [ORDER_COUNT_W-1:0] order_count;

  // A pass takes the tag of the pass two before it, so it is taken only after
  // the done of that pass, because the constant answers of both would mix.
  assign uop_ready_o = order_ready && !offer_q && !tag_busy_q[next_tag_q];
  assign take        = uop_valid_i && uop_ready_o;
  assign no_pass     = uop_i.hdr.skip || (uop_i.op == BOP_NOP);
  assign bypass      = take && no_pass && (order_count == '0);
  assign lift_range  = (uop_i.tgt_count != '0);

  always_comb begin
    pass_next         = '0;
    pass_next.tag     = next_tag_q;
    pass_next.ctx     = uop_i.hdr.ctx;
    pass_next.log_n   = uop_i.log_n;
    pass_next.src_row = uop_i.src_row;
    pass_next.aux_row = uop_i.aux_row;
    pass_next.dst_row = uop_i.dst_row;

    sel_next          = '0;
    sel_next.set      = uop_i.set;
    sel_next.ctx      = uop_i.hdr.ctx;
    sel_next.p_at     = '1;

    unique case (uop_i.op)
      BOP_EXT_QP: begin
        pass_next.mode      = BMODE_EXT;
        pass_next.src_count = uop_i.level;
        pass_next.dst_count = uop_i.p_count;
        sel_next.dst_base   = uop_i.q_count;
        sel_next.stride     = uop_i.level;
        sel_next.ymul_conv  = 1'b1;
        sel_next.corr       = CORR_CONV;
        sel_next.mac        = MAC_CONV;
      end
      BOP_EXT_PQ: begin
        pass_next.mode      = BMODE_EXT;
        pass_next.src_count = uop_i.p_count;
        pass_next.dst_count = uop_i.level;
        sel_next.src_base   = uop_i.q_count;
        sel_next.stride     = uop_i.p_count;
        sel_next.corr       = CORR_SET;
        sel_next.mac        = MAC_SET;
      end
      // A lift with tgt_count 0 goes to every Q prime below its source.
      BOP_LIFT: begin
        pass_next.mode      = BMODE_LIFT;
        pass_next.src_count = IDX_W'(1);
        pass_next.dst_count = lift_range ? uop_i.tgt_count : uop_i.level - IDX_W'(1);
        sel_next.src_base   = uop_i.level - IDX_W'(1);
        sel_next.dst_base   = lift_range ? uop_i.tgt_first : '0;
        sel_next.corr       = CORR_SET;
        sel_next.mac        = MAC_R2;
      end
      BOP_DIGIT: begin
        pass_next.mode      = BMODE_EXT;
        pass_next.src_count = uop_i.count;
        pass_next.dst_count = uop_i.level + uop_i.p_count - uop_i.count;
        pass_next.gap_at    = uop_i.first;
        pass_next.gap       = uop_i.count;
        sel_next.src_base   = uop_i.first;
        sel_next.stride     = uop_i.count;
        sel_next.gap_at     = uop_i.first;
        sel_next.gap        = uop_i.count;
        sel_next.p_at       = uop_i.level - uop_i.count;
        sel_next.p_shift    = uop_i.q_count - uop_i.level + uop_i.count;
        sel_next.ymul_conv  = 1'b1;
        sel_next.conv_slot  = uop_i.slot[0];
        sel_next.corr       = CORR_CONV;
        sel_next.mac        = MAC_CONV;
      end
      BOP_EXT: begin
        pass_next.mode      = BMODE_EXT;
        pass_next.src_count = uop_i.count;
        pass_next.dst_count = uop_i.tgt_count;
        sel_next.src_base   = uop_i.first;
        sel_next.dst_base   = uop_i.tgt_first;
        sel_next.stride     = uop_i.count;
        sel_next.ymul_conv  = 1'b1;
        sel_next.conv_slot  = uop_i.slot[0];
        sel_next.corr       = CORR_CONV;
        sel_next.mac        = MAC_CONV;
      end
      BOP_IP: begin
        pass_next.mode      = BMODE_IP;
        pass_next.src_count = uop_i.count;
        pass_next.dst_count = IDX_W'(2);
        pass_next.src_step  = uop_i.src_step;
        pass_next.aux2_row  = uop_i.aux2_row;
        pass_next.dst2_row  = uop_i.dst2_row;
        pass_next.window    = uop_i.window;
        pass_next.slot      = uop_i.slot;
        pass_next.partial   = uop_i.partial;
        pass_next.pair      = uop_i.pair;
        sel_next.dst_base   = uop_i.first;
        sel_next.one_prime  = 1'b1;
        sel_next.corr       = CORR_R2;
        sel_next.aux_r2     = 1'b1;
      end
      // Stored target b of the lift is auxiliary prime b - 1. The channel
      // asks for index 0 too, and gets the last P or Q prime, which it does
      // not use.
      BOP_ILIFT: begin
        pass_next.mode      = BMODE_ILIFT;
        pass_next.src_count = uop_i.level;
        pass_next.dst_count = uop_i.a_count;
        pass_next.lift_e    = uop_i.lift_e;
        sel_next.dst_base   = uop_i.q_count + uop_i.p_count - IDX_W'(1);
        sel_next.stride     = uop_i.level;
        sel_next.ymul_conv  = 1'b1;
        sel_next.conv_slot  = uop_i.slot[0];
        sel_next.corr       = CORR_CONV;
        sel_next.aux_conv   = 1'b1;
        sel_next.mac        = MAC_CONV;
      end
      BOP_IFLOOR: begin
        pass_next.mode      = BMODE_IFLOOR;
        pass_next.src_count = uop_i.level;
        pass_next.dst_count = uop_i.a_count;
        sel_next.dst_base   = uop_i.q_count + uop_i.p_count;
        sel_next.stride     = uop_i.level;
        sel_next.ymul_conv  = 1'b1;
        sel_next.conv_slot  = uop_i.slot[0];
        sel_next.corr       = CORR_CONV;
        sel_next.aux_conv   = 1'b1;
        sel_next.mac        = MAC_CONV;
      end

      // The channel (index 0) is m_sk, the last auxiliary prime, and
      // stored target b is q_{b-1}: p_shift wraps the index back to 0.
      BOP_ISK: begin
        pass_next.mode      = BMODE_ISK;
        pass_next.src_count = uop_i.a_count - IDX_W'(1);
        pass_next.dst_count = uop_i.level;
        sel_next.src_base   = uop_i.q_count + uop_i.p_count;
        sel_next.dst_base   = uop_i.q_count + uop_i.p_count + uop_i.a_count - IDX_W'(1);
        sel_next.p_at       = IDX_W'(1);
        sel_next.p_shift    = IDX_W'(0) - (uop_i.q_count + uop_i.p_count + uop_i.a_count);
        sel_next.stride     = uop_i.a_count - IDX_W'(1);
        sel_next.ymul_conv  = 1'b1;
        sel_next.conv_slot  = uop_i.slot[0];
        sel_next.corr       = CORR_CONV;
        sel_next.aux_conv   = 1'b1;
        sel_next.mac        = MAC_CONV;
      end
      default: begin
        pass_next.mode      = BMODE_TQ;
        pass_next.src_count = uop_i.level;
        pass_next.dst_count = uop_i.p_count;
        sel_next.dst_base   = uop_i.q_count;
        sel_next.stride     = uop_i.q_count;
        sel_next.est_theta  = 1'b1;
        sel_next.corr       = CORR_R2;
        sel_next.aux        = 1'b1;
        sel_next.mac        = MAC_OMEGA;
      end
    endcase
  end

  // Completion order. A paired inner product frees the slots of both halves
  // in one window.
  always_comb begin
    order_in        = '0;
    order_in.pass   = !no_pass;
    order_in.credit = (uop_i.op == BOP_IP);
    order_in.ctx    = uop_i.hdr.ctx;
    order_in.count  = uop_i.pair ? {uop_i.count[RP_PRIME_W-1:0], 1'b0} : uop_i.count;
  end

  assign order_pop = order_valid && (!order_head.pass || bconv_done_i.valid || (done_pending_q != '0));

  rp_fifo #(
      .DEPTH (ORDER_DEPTH),
      .data_t(order_t)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take && !bypass),
      .in_ready_o (order_ready),
      .in_data_i  (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  // An inner product frees its window space also when it is skipped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q         <= '0;
      err_q          <= '0;
      credit_q       <= '0;
      done_pending_q <= '0;
    end else begin
      done_q         <= '0;
      err_q          <= bconv_err_i;
      credit_q       <= '0;
      done_pending_q <= done_pending_q + 2'(bconv_done_i.valid) - 2'(order_pop && order_head.pass);
      if (bypass) begin
        done_q <= '{valid: 1'b1, ctx: uop_i.hdr.ctx};
        if (order_in.credit) begin
          credit_q <= '{valid: 1'b1, ctx: uop_i.hdr.ctx, count: order_in.count};
        end
      end else if (order_pop) begin
        done_q <= '{valid: 1'b1, ctx: order_head.ctx};
        if (order_head.credit) begin
          credit_q <= '{valid: 1'b1, ctx: order_head.ctx, count: order_head.count};
        end
      end
    end
  end

  // Pass tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q      <= 1'b0;
      tag_busy_q   <= '0;
      next_tag_q   <= 1'b0;
      oldest_tag_q <= 1'b0;
    end else begin
      if (take && !no_pass) begin
        offer_q                <= 1'b1;
        tag_busy_q[next_tag_q] <= 1'b1;
        next_tag_q             <= !next_tag_q;
      end else if (offer_q && pass_ready_i) begin
        offer_q <= 1'b0;
      end
      if (bconv_done_i.valid) begin
        tag_busy_q[oldest_tag_q] <= 1'b0;
        oldest_tag_q             <= !oldest_tag_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && !no_pass) begin
      pass_q            <= pass_next;
      sel_q[next_tag_q] <= sel_next;
    end
  end

  assign pass_valid_o = offer_q;
  assign pass_o       = pass_q;
  assign done_o       = done_q;
  assign err_o        = err_q;
  assign credit_o     = credit_q;

  // ---------------------------------------------------------------------------
  // Constant stores
  // ---------------------------------------------------------------------------

  rp_scale_store #(
      .CFG(CFG)
  ) u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .const_wr_i     (const_wr_i),
      .sel_i          (sel_q),
      .src_const_req_i(src_const_req_i),
      .src_const_o    (src_const_o),
      .dst_const_req_i(dst_const_req_i),
      .dst_const_o    (dst_const_o),
      .mac_const_req_i(mac_const_req_i),
      .mac_const_o    (mac_const_o),
      .lookup_valid_i (lookup_valid_i),
      .lookup_set_i   (lookup_set_i),
      .lookup_index_i (lookup_index_i),
      .lookup_data_o  (lookup_data_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned GROUP_MAX = rp_group_max(CFG);

  logic [RP_CTX-1:0][COUNT_W-1:0] taken_q;
  logic [RP_CTX-1:0][COUNT_W-1:0] done_count_q;
  logic [       1:0]              asked_q      [3];
  logic [       1:0]              asked_tag_q  [3];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q      <= '0;
      done_count_q <= '0;
      for (int unsigned channel = 0; channel < 3; channel++) begin
        asked_q[channel]     <= '0;
        asked_tag_q[channel] <= '0;
      end
    end else begin
      if (take) begin
        taken_q[uop_i.hdr.ctx] <= taken_q[uop_i.hdr.ctx] + 1'b1;
      end
      if (done_o.valid) begin
        done_count_q[done_o.ctx] <= done_count_q[done_o.ctx] + 1'b1;
      end
      asked_q[0]     <= {asked_q[0][0], src_const_req_i.valid};
      asked_q[1]     <= {asked_q[1][0], dst_const_req_i.valid};
      asked_q[2]     <= {asked_q[2][0], mac_const_req_i.valid};
      asked_tag_q[0] <= {asked_tag_q[0][0], src_const_req_i.tag};
      asked_tag_q[1] <= {asked_tag_q[1][0], dst_const_req_i.tag};
      asked_tag_q[2] <= {asked_tag_q[2][0], mac_const_req_i.tag};
    end
  end

  done_not_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o.valid |-> done_count_q[done_o.ctx] < taken_q[done_o.ctx]);

  pass_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pass_valid_o && !pass_ready_i) |=> (pass_valid_o && $stable(
      pass_o
  )));

  // passes end in the order they were handed over
  bconv_done_for_oldest_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bconv_done_i.valid |-> tag_busy_q[oldest_tag_q] && !(offer_q && pass_q.tag == oldest_tag_q)
      && (bconv_done_i.ctx == sel_q[oldest_tag_q].ctx));

  bconv_err_for_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bconv_err_i.valid |-> (tag_busy_q != '0)
      && ((tag_busy_q[0] && bconv_err_i.ctx == sel_q[0].ctx) || (tag_busy_q[1] && bconv_err_i.ctx == sel_q[1].ctx)));

  requests_of_handed_over_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (src_const_req_i.valid || dst_const_req_i.valid || mac_const_req_i.valid) |->
      (!src_const_req_i.valid || (tag_busy_q[src_const_req_i.tag] && !(offer_q && pass_q.tag == src_const_req_i.tag)))
      && (!dst_const_req_i.valid || (tag_busy_q[dst_const_req_i.tag] && !(offer_q && pass_q.tag == dst_const_req_i.tag)))
      && (!mac_const_req_i.valid || (tag_busy_q[mac_const_req_i.tag] && !(offer_q && pass_q.tag == mac_const_req_i.tag))));

  // The selection of a tag is written only when no answer of that tag is
  // still on its way.
  selection_kept_for_answers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take && !no_pass) |->
      !(asked_q[0][0] && asked_tag_q[0][0] == next_tag_q) && !(asked_q[0][1] && asked_tag_q[0][1] == next_tag_q)
      && !(asked_q[1][0] && asked_tag_q[1][0] == next_tag_q) && !(asked_q[1][1] && asked_tag_q[1][1] == next_tag_q)
      && !(asked_q[2][0] && asked_tag_q[2][0] == next_tag_q) && !(asked_q[2][1] && asked_tag_q[2][1] == next_tag_q));

  done_pending_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (done_pending_q <= 2'd2) && ((done_pending_q == '0) || order_valid));

  known_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take && !no_pass) |-> uop_i.op inside {BOP_EXT_QP, BOP_EXT_PQ, BOP_LIFT, BOP_TQ, BOP_DIGIT, BOP_IP,
                                           BOP_ILIFT, BOP_IFLOOR, BOP_ISK, BOP_EXT});

  credit_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_o.valid |-> done_o.valid && (done_o.ctx == credit_o.ctx));

  digit_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take && !no_pass && uop_i.op == BOP_DIGIT) |->
      (uop_i.count != '0) && (uop_i.first + uop_i.count <= uop_i.level) && (uop_i.level <= uop_i.q_count)
      && (uop_i.level + uop_i.p_count > uop_i.count));

  inner_product_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take && !no_pass && uop_i.op == BOP_IP) |->
      (uop_i.count != '0) && (32'(uop_i.count) <= GROUP_MAX) && (uop_i.window != '0)
      && (uop_i.slot < uop_i.window));

  // Both halves of digit a sit at slots slot + 2 a and slot + 2 a + 1, so the
  // window must hold the 2 count limb-digits of the limb at once.
  paired_inner_product_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take && !no_pass && uop_i.op == BOP_IP && uop_i.pair) |->
      !uop_i.window[0] && !uop_i.slot[0] && (uop_i.slot < uop_i.window)
      && (32'(uop_i.count) * 2 <= 32'(uop_i.window)));

  // a skipped inner product returns its credit too, so the doubling is
  // checked on every one
  paired_credit_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take && uop_i.op == BOP_IP && uop_i.pair) |-> (32'(uop_i.count) <= GROUP_MAX));

  credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_o.valid |-> (32'(credit_o.count) <= 2 * GROUP_MAX));

  extension_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take && !no_pass && uop_i.op == BOP_EXT) |->
      (uop_i.count != '0) && (uop_i.tgt_count != '0)
      && (32'(uop_i.first) + 32'(uop_i.count) <= 32'(uop_i.q_count) + 32'(uop_i.p_count) + 32'(uop_i.a_count))
      && (32'(uop_i.tgt_first) + 32'(uop_i.tgt_count)
          <= 32'(uop_i.q_count) + 32'(uop_i.p_count) + 32'(uop_i.a_count))
      && (32'(uop_i.q_count) + 32'(uop_i.p_count) + 32'(uop_i.a_count) <= CFG.limbs_max));

  // disjoint runs keep the matrix of count x tgt_count words inside a slot
  extension_runs_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take && !no_pass && uop_i.op == BOP_EXT) |->
      (32'(uop_i.first) + 32'(uop_i.count) <= 32'(uop_i.tgt_first))
      || (32'(uop_i.tgt_first) + 32'(uop_i.tgt_count) <= 32'(uop_i.first)));

  // The lift and the fast floor read slot 0 and Shenoy-Kumaresan slot 1.
  integer_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take && !no_pass && uop_i.op inside {BOP_ILIFT, BOP_IFLOOR, BOP_ISK}) |->
      (uop_i.a_count >= IDX_W'(2)) && (uop_i.level != '0) && (uop_i.level <= uop_i.q_count)
      && (32'(uop_i.q_count) + 32'(uop_i.p_count) + 32'(uop_i.a_count) <= CFG.limbs_max)
      && (uop_i.slot[0] == (uop_i.op == BOP_ISK)));

  integer_lift_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take && !no_pass && uop_i.op == BOP_ILIFT) |->
      (32'(uop_i.lift_e) >= RP_LIFT_E_MIN) && (32'(uop_i.lift_e) <= RP_LIFT_E_MAX));

  integer_floor_full_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take && !no_pass && uop_i.op inside {BOP_IFLOOR, BOP_ISK}) |-> (uop_i.level == uop_i.q_count));

  lift_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take && !no_pass && uop_i.op == BOP_LIFT) |-> CFG.has_rescale);

  lift_targets_below_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take && !no_pass && uop_i.op == BOP_LIFT) |->
      (uop_i.level >= IDX_W'(2)) && (32'(uop_i.level) <= CFG.limbs_max)
      && (!lift_range || (32'(uop_i.tgt_first) + 32'(uop_i.tgt_count) < 32'(uop_i.level))));
`endif

endmodule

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

  typedef enum logic [1:0] {
    SCALE_IDLE,
    SCALE_OFFER,
    SCALE_RUN
  } scale_state_e;

  // ---------------------------------------------------------------------------
  // Micro-operation to pass
  // ---------------------------------------------------------------------------

  scale_state_e   state_q;
  rp_bconv_pass_t pass_q;
  rp_bconv_pass_t pass_next;
  rp_scale_sel_t  sel_q;
  rp_scale_sel_t  sel_next;
  rp_done_t       done_q;
  rp_err_t        err_q;
  rp_credit_t     credit_q;
  logic           take;
  logic           no_pass;

  assign uop_ready_o = (state_q == SCALE_IDLE);
  assign take        = uop_valid_i && uop_ready_o;
  assign no_pass     = uop_i.hdr.skip || (uop_i.op == BOP_NOP);

  always_comb begin
    pass_next         = '0;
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
      BOP_LIFT: begin
        pass_next.mode      = BMODE_LIFT;
        pass_next.src_count = IDX_W'(1);
        pass_next.dst_count = uop_i.level - IDX_W'(1);
        sel_next.src_base   = uop_i.level - IDX_W'(1);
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
        sel_next.dst_base   = uop_i.first;
        sel_next.one_prime  = 1'b1;
        sel_next.corr       = CORR_R2;
        sel_next.aux_r2     = 1'b1;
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

  // One pass is in flight at a time. The constant requests carry no pass
  // tag, so the next pass is offered only after the done of the last one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SCALE_IDLE;
      done_q   <= '0;
      err_q    <= '0;
      credit_q <= '0;
    end else begin
      done_q   <= '0;
      err_q    <= bconv_err_i;
      credit_q <= '0;

      // An inner product frees its window space also when it is skipped.
      unique case (state_q)
        SCALE_IDLE: begin
          if (take && no_pass) begin
            done_q <= '{valid: 1'b1, ctx: uop_i.hdr.ctx};
            if (uop_i.op == BOP_IP) begin
              credit_q <= '{valid: 1'b1, ctx: uop_i.hdr.ctx, count: uop_i.count};
            end
          end else if (take) begin
            state_q <= SCALE_OFFER;
          end
        end

        SCALE_OFFER: begin
          if (pass_ready_i) begin
            state_q <= SCALE_RUN;
          end
        end

        SCALE_RUN: begin
          if (bconv_done_i.valid) begin
            done_q  <= '{valid: 1'b1, ctx: pass_q.ctx};
            state_q <= SCALE_IDLE;
            if (pass_q.mode == BMODE_IP) begin
              credit_q <= '{valid: 1'b1, ctx: pass_q.ctx, count: pass_q.src_count};
            end
          end
        end

        default: state_q <= SCALE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && !no_pass) begin
      pass_q <= pass_next;
      sel_q  <= sel_next;
    end
  end

  assign pass_valid_o = (state_q == SCALE_OFFER);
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
  logic [       1:0]              answer_q     [3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q      <= '0;
      done_count_q <= '0;
      for (int unsigned channel = 0; channel < 3; channel++) begin
        answer_q[channel] <= '0;
      end
    end else begin
      if (take) begin
        taken_q[uop_i.hdr.ctx] <= taken_q[uop_i.hdr.ctx] + 1'b1;
      end
      if (done_o.valid) begin
        done_count_q[done_o.ctx] <= done_count_q[done_o.ctx] + 1'b1;
      end
      answer_q[0] <= {answer_q[0][0], src_const_req_i.valid};
      answer_q[1] <= {answer_q[1][0], dst_const_req_i.valid};
      answer_q[2] <= {answer_q[2][0], mac_const_req_i.valid};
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

  bconv_done_for_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bconv_done_i.valid |-> (state_q == SCALE_RUN) && (bconv_done_i.ctx == pass_q.ctx));

  bconv_err_for_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bconv_err_i.valid |-> (state_q == SCALE_RUN) && (bconv_err_i.ctx == pass_q.ctx));

  requests_inside_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (src_const_req_i.valid || dst_const_req_i.valid || mac_const_req_i.valid) |-> (state_q == SCALE_RUN));

  // A request answered in its second cycle finds the selection of its pass
  // unchanged, because a new pass is taken only after a done.
  answers_keep_selection :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (answer_q[0] != '0 || answer_q[1] != '0 || answer_q[2] != '0) |-> $stable(
      sel_q
  ));

  known_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take && !no_pass) |-> uop_i.op inside {BOP_EXT_QP, BOP_EXT_PQ, BOP_LIFT, BOP_TQ, BOP_DIGIT, BOP_IP});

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

  lift_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take && !no_pass && uop_i.op == BOP_LIFT) |-> CFG.has_rescale);
`endif

endmodule

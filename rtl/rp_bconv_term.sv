// =============================================================================
// rp_bconv_term.sv : term sequencer and buffer ownership of the conversion array
// =============================================================================

module rp_bconv_term #(
    parameter  int unsigned RESULT_ROWS = 16,
    parameter  int unsigned CLAIM_AHEAD = 10,
    localparam int unsigned RESULT_W    = $clog2(RESULT_ROWS)
) (
    input  logic                                                                 clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic                                                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rp_bconv_ctl_pkg::rp_bconv_block_t [                             3:0] block_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the fields of a filled block are read
    input  rp_bconv_ctl_pkg::rp_bconv_front_t                                    front_last_i,
    input  rp_bconv_ctl_pkg::rp_bconv_front_t                                    front_z_i,
    input  rp_bconv_ctl_pkg::rp_bconv_back_t                                     back_lift_i,
    input  rp_bconv_ctl_pkg::rp_bconv_back_t                                     back_sk_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              [                      RESULT_W:0] result_used_i,
    output logic                                                                 issue_o,
    output logic                                                                 target_start_o,
    output logic                                                                 high_o,
    output logic                              [                             2:0] block_o,
    output logic                              [                             1:0] buffer_o,
    output logic                              [                             1:0] issue_index_o,
    output logic                              [                             1:0] issue_buffer_o,
    output logic                                                                 channel_o,
    output logic                                                                 claim_o,
    output rp_bconv_ctl_pkg::rp_bconv_block_t                                    issue_block_o,
    output logic                              [rp_bconv_pkg::RP_BCONV_IDX_W-1:0] term_o,
    output logic                              [rp_bconv_pkg::RP_BCONV_IDX_W-1:0] target_o,
    output rp_bconv_ctl_pkg::rp_bconv_term_e                                     term_kind_o,
    output rp_bconv_ctl_pkg::rp_bconv_back_t                                     back_o,
    output logic                              [                             3:0] full_o,
    output logic                                                                 claim_window_o,
    output logic                                                                 meta_we_o,
    output logic                              [                    RESULT_W-1:0] meta_slot_o,
    output rp_bconv_ctl_pkg::rp_bconv_meta_t                                     meta_o,
    output rp_bconv_pkg::rp_bconv_const_req_t                                    dst_const_req_o,
    output rp_bconv_pkg::rp_bconv_const_req_t                                    mac_const_req_o
);

  import rp_pkg::*;
  import rp_bconv_pkg::*;
  import rp_bconv_ctl_pkg::*;

  typedef logic [RP_ROW_W-1:0] row_t;
  typedef logic [RP_BCONV_IDX_W-1:0] index_t;

  // ---------------------------------------------------------------------------
  // Term sequencer
  // ---------------------------------------------------------------------------

  // Terms run target by target, and within a target source by source with the
  // two coefficients of each column on consecutive cycles. The sequencer only
  // waits before the first term of a stored target, for a free result row, and
  // before the v term of an integer target, for the channel's v.
  //
  // ILIFT and ISK blocks run their redundant channel as target 0. Block b
  // runs the channel of block b + 1 of the same pass between its own stored
  // targets, so that the reduction of that channel is hidden behind them. A
  // block whose channel did not run ahead runs it first and waits for its v.
  /* verilator lint_off UNUSEDSIGNAL */  // lift_e comes with the issued block
  rp_bconv_block_t                base_block;
  /* verilator lint_on UNUSEDSIGNAL */
  rp_bconv_block_t                issue_block;
  logic            [         2:0] back_block_q;
  logic            [         1:0] back_buffer_q;
  logic            [         3:0] full_q;
  logic            [         3:0] channel_done_q;
  logic            [         3:0] v_ready_q;
  logic                           ahead_q;
  index_t                         term_left;
  index_t                         target_q;
  index_t                         term_q;
  logic                           high_q;
  logic            [RESULT_W-1:0] slot_q;
  logic            [RESULT_W-1:0] result_alloc_q;
  index_t                         term_count;
  rp_bconv_term_e                 term_kind;
  logic                           target_start;
  logic                           issue;
  logic                           term_last;
  logic                           target_last;
  logic                           wait_row;
  logic                           wait_v;
  rp_bconv_back_t                 back_in;

  logic            [         1:0] base_index;
  logic            [         1:0] next_index;
  logic            [         1:0] next_buffer;
  logic                           channel_mode;
  logic                           can_run_ahead;
  logic                           ahead;
  index_t                         own_target;
  index_t                         target;
  logic                           channel;
  logic            [         1:0] issue_index;
  logic            [         1:0] issue_buffer;

  assign base_index = back_block_q[1:0];
  assign next_index = base_index + 1'b1;
  assign next_buffer = (back_buffer_q == 2'(BUFFERS - 1)) ? '0 : back_buffer_q + 1'b1;
  assign base_block = block_i[base_index];
  assign channel_mode = rp_bconv_has_channel(base_block.mode);
  assign can_run_ahead = !base_block.last && full_q[next_index] && !channel_done_q[next_index];

  // Current target: the block's own channel, the next block's, or a stored
  // one. The next block's channel goes before the first stored target at
  // which that block is filled.
  assign own_target = (channel_mode && target_q == '0 && channel_done_q[base_index]) ? index_t'(1) : target_q;
  assign ahead = ahead_q || ((term_q == '0) && !high_q && channel_mode && (own_target != '0) && can_run_ahead);
  assign target = ahead ? '0 : own_target;

  assign channel = channel_mode && (target == '0);
  assign issue_index = ahead ? next_index : base_index;
  assign issue_buffer = ahead ? next_buffer : back_buffer_q;
  assign issue_block = block_i[issue_index];

  assign target_start = (term_q == '0) && !high_q;
  assign term_last = (term_q == term_count - 1'b1);
  assign target_last  = channel_mode ? (!channel && target == base_block.dst_count)
                                     : (target == base_block.dst_count - 1'b1);
  assign wait_row = target_start && !channel && (result_used_i >= (RESULT_W + 1)'(RESULT_ROWS));
  assign wait_v = channel_mode && !channel && (term_kind == TERM_VLO) && !v_ready_q[base_index];
  assign issue = full_q[issue_index] && !wait_row && !wait_v;

  always_comb begin
    unique case (base_block.mode)
      BMODE_EXT:               term_count = base_block.src_count;
      BMODE_TQ:                term_count = base_block.src_count + index_t'(3);
      BMODE_IP:                term_count = base_block.src_count + index_t'(base_block.partial);
      BMODE_ILIFT:             term_count = base_block.src_count + index_t'(!channel);
      BMODE_IFLOOR, BMODE_ISK: term_count = base_block.src_count + index_t'(1);
      default:                 term_count = index_t'(1);
    endcase
    if (term_q < base_block.src_count) begin
      term_kind = TERM_SRC;
    end else if (term_q == base_block.src_count) begin
      term_kind = (channel_mode && !channel) ? TERM_VLO : TERM_AUX;
    end else if (term_q == base_block.src_count + 1'b1) begin
      term_kind = TERM_VLO;
    end else begin
      term_kind = TERM_VHI;
    end
    back_in         = '0;
    back_in.valid   = issue;
    back_in.high    = high_q;
    back_in.term    = term_kind;
    back_in.mode    = base_block.mode;
    back_in.block   = issue_index;
    back_in.buffer  = issue_buffer;
    back_in.first   = (term_q == '0);
    back_in.last    = term_last;
    back_in.channel = channel;
    back_in.lift_e  = issue_block.lift_e;
    back_in.slot    = SLOT_W'(target_start ? result_alloc_q : slot_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_block_q   <= '0;
      target_q       <= '0;
      ahead_q        <= 1'b0;
      term_q         <= '0;
      high_q         <= 1'b0;
      slot_q         <= '0;
      result_alloc_q <= '0;
    end else if (issue) begin
      high_q   <= !high_q;
      target_q <= own_target;
      ahead_q  <= ahead;
      if (target_start && !channel) begin
        slot_q         <= result_alloc_q;
        result_alloc_q <= result_alloc_q + 1'b1;
      end
      if (high_q) begin
        if (term_last) begin
          term_q  <= '0;
          ahead_q <= 1'b0;
          if (channel) begin
            target_q <= ahead ? own_target : index_t'(1);
          end else if (target_last) begin
            target_q     <= '0;
            back_block_q <= back_block_q + 1'b1;
          end else begin
            target_q <= own_target + 1'b1;
          end
        end else begin
          term_q <= term_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result row placement
  // ---------------------------------------------------------------------------

  // Targets from gap_at on skip gap limbs. The two halves of BMODE_IP go to
  // their own rows. Stored target b of a channel pass has index b + 1.
  index_t stored;
  index_t target_limb;
  row_t   target_base;

  always_comb begin
    stored      = channel_mode ? index_t'(target - 1'b1) : target;
    target_limb = stored + ((stored >= base_block.gap_at) ? base_block.gap : '0);
    target_base = base_block.dst_row;
    if (base_block.mode == BMODE_IP) begin
      target_limb = '0;
      if (target[0]) begin
        target_base = base_block.dst2_row;
      end
    end
  end

  assign meta_we_o = issue && target_start && !channel;
  assign meta_slot_o = result_alloc_q;
  assign meta_o = '{
          row: target_base + (row_t'(target_limb) << base_block.limb_shift) + base_block.row,
          ctx: base_block.ctx,
          last: base_block.last && target_last
      };

  // ---------------------------------------------------------------------------
  // Buffer ownership
  // ---------------------------------------------------------------------------

  logic block_filled;
  logic lift_filled;
  logic block_released;

  // Blocks without an estimate are complete once their last row is written
  // to its buffer.
  assign block_filled   = front_last_i.valid && front_last_i.block_last && front_last_i.high
      && has_estimate(
      front_last_i.mode
  );
  assign lift_filled = front_z_i.valid && front_z_i.block_last && front_z_i.high && !has_estimate(
      front_z_i.mode
  );
  assign block_released = issue && high_q && term_last && target_last;
  assign term_left = term_count - term_q;

  // Within a stored target the terms issue every cycle once v is ready, so
  // the cycles left are known.
  assign claim_window_o = full_q[base_index] && target_last && (!target_start || issue)
      && (!channel_mode || v_ready_q[base_index])
      && ({term_left, 1'b0} - (RP_BCONV_IDX_W + 1)'(high_q) <= (RP_BCONV_IDX_W + 1)'(CLAIM_AHEAD));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= '0;
    end else begin
      if (block_filled) begin
        full_q[front_last_i.block] <= 1'b1;
      end
      if (lift_filled) begin
        full_q[front_z_i.block] <= 1'b1;
      end
      if (block_released) begin
        full_q[base_index] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Redundant channel and its v
  // ---------------------------------------------------------------------------

  logic lift_ready;
  logic sk_ready;

  assign lift_ready = back_lift_i.valid && back_lift_i.channel && back_lift_i.last && back_lift_i.high
      && (back_lift_i.mode == BMODE_ILIFT);
  assign sk_ready = back_sk_i.valid && back_sk_i.channel && back_sk_i.last && back_sk_i.high
      && (back_sk_i.mode == BMODE_ISK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_done_q <= '0;
      v_ready_q      <= '0;
    end else begin
      if (block_released) begin
        channel_done_q[base_index] <= 1'b0;
        v_ready_q[base_index]      <= 1'b0;
      end
      if (issue && channel && high_q && term_last) begin
        channel_done_q[issue_index] <= 1'b1;
      end
      if (lift_ready) begin
        v_ready_q[back_lift_i.block] <= 1'b1;
      end
      if (sk_ready) begin
        v_ready_q[back_sk_i.block] <= 1'b1;
      end
    end
  end

  // buffers are taken in turn, block number mod BUFFERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_buffer_q <= '0;
    end else if (block_released) begin
      back_buffer_q <= next_buffer;
    end
  end

  // ---------------------------------------------------------------------------
  // Constant requests of the terms
  // ---------------------------------------------------------------------------

  always_comb begin
    mac_const_req_o = '0;
    mac_const_req_o.valid = issue && !high_q && (term_kind == TERM_SRC) && (base_block.mode != BMODE_IP);
    mac_const_req_o.tag = issue_block.tag;
    mac_const_req_o.src = term_q;
    mac_const_req_o.dst = target;
    dst_const_req_o = '0;
    dst_const_req_o.valid = issue && target_start && !(channel && base_block.mode == BMODE_ILIFT);
    dst_const_req_o.tag = issue_block.tag;
    dst_const_req_o.dst = target;
  end

  assign issue_o        = issue;
  assign target_start_o = target_start;
  assign high_o         = high_q;
  assign block_o        = back_block_q;
  assign buffer_o       = back_buffer_q;
  assign issue_index_o  = issue_index;
  assign issue_buffer_o = issue_buffer;
  assign channel_o      = channel;
  assign claim_o        = issue && target_start && !channel;
  assign issue_block_o  = issue_block;
  assign term_o         = term_q;
  assign target_o       = target;
  assign term_kind_o    = term_kind;
  assign back_o         = back_in;
  assign full_o         = full_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  back_from_full_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> full_q[base_index] && full_q[issue_index]);

  // the look-ahead stays inside the pass of the block that runs it
  ahead_within_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue && ahead) |->
    channel && !base_block.last && (block_i[next_index].tag == base_block.tag)
    && (block_i[next_index].ctx == base_block.ctx) && (block_i[next_index].mode == base_block.mode));

  // a block's channel runs once, and before any of its stored targets
  channel_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue && channel && target_start) |-> !channel_done_q[issue_index]);

  channel_before_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue && channel_mode && !channel) |-> channel_done_q[base_index]);

  v_ready_before_v_term :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue && channel_mode && term_kind == TERM_VLO) |-> v_ready_q[base_index] && !ahead);

  // only the v term waits for the channel; the source terms before it run meanwhile, which the wait
  // bound of the v term counts on
  source_terms_never_wait_for_v :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (full_q[issue_index] && !wait_row && channel_mode && !channel && term_kind != TERM_VLO) |-> issue);

  v_ready_of_issued_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lift_ready || sk_ready) |-> channel_done_q[lift_ready ? back_lift_i.block : back_sk_i.block]);

  back_buffer_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(back_buffer_q) < BUFFERS);

  no_matrix_constant_in_inner_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue && issue_block.mode == BMODE_IP) |-> !mac_const_req_o.valid);

  mac_constant_of_issued_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mac_const_req_o.valid |-> (mac_const_req_o.src < issue_block.src_count)
    && (mac_const_req_o.dst < issue_block.dst_count + index_t'(rp_bconv_has_channel(
      issue_block.mode
  ))));

  // one request per target, at least two cycles apart
  target_constant_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dst_const_req_o.valid |=> !dst_const_req_o.valid);
`endif

endmodule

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
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              [                      RESULT_W:0] result_used_i,
    output logic                                                                 issue_o,
    output logic                                                                 target_start_o,
    output logic                                                                 high_o,
    output logic                              [                             2:0] block_o,
    output logic                              [                             1:0] buffer_o,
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
  // waits before the first term of a target, for a free result row.
  rp_bconv_block_t                issue_block;
  logic            [         2:0] back_block_q;
  logic            [         1:0] back_buffer_q;
  logic            [         3:0] full_q;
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
  rp_bconv_back_t                 back_in;

  assign issue_block = block_i[back_block_q[1:0]];
  assign target_start = (term_q == '0) && !high_q;
  assign issue = full_q[back_block_q[1:0]] && (!target_start || (result_used_i < (RESULT_W + 1)'(RESULT_ROWS)));
  assign term_last = (term_q == term_count - 1'b1);
  assign target_last = (target_q == issue_block.dst_count - 1'b1);

  always_comb begin
    unique case (issue_block.mode)
      BMODE_EXT: term_count = issue_block.src_count;
      BMODE_TQ:  term_count = issue_block.src_count + index_t'(3);
      BMODE_IP:  term_count = issue_block.src_count + index_t'(issue_block.partial);
      default:   term_count = index_t'(1);
    endcase
    if (term_q < issue_block.src_count) begin
      term_kind = TERM_SRC;
    end else if (term_q == issue_block.src_count) begin
      term_kind = TERM_AUX;
    end else if (term_q == issue_block.src_count + 1'b1) begin
      term_kind = TERM_VLO;
    end else begin
      term_kind = TERM_VHI;
    end
    back_in        = '0;
    back_in.valid  = issue;
    back_in.high   = high_q;
    back_in.term   = term_kind;
    back_in.mode   = issue_block.mode;
    back_in.block  = back_block_q[1:0];
    back_in.buffer = back_buffer_q;
    back_in.first  = (term_q == '0);
    back_in.last   = term_last;
    back_in.slot   = SLOT_W'(target_start ? result_alloc_q : slot_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_block_q   <= '0;
      target_q       <= '0;
      term_q         <= '0;
      high_q         <= 1'b0;
      slot_q         <= '0;
      result_alloc_q <= '0;
    end else if (issue) begin
      high_q <= !high_q;
      if (target_start) begin
        slot_q         <= result_alloc_q;
        result_alloc_q <= result_alloc_q + 1'b1;
      end
      if (high_q) begin
        if (term_last) begin
          term_q <= '0;
          if (target_last) begin
            target_q     <= '0;
            back_block_q <= back_block_q + 1'b1;
          end else begin
            target_q <= target_q + 1'b1;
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
  // their own rows.
  index_t target_limb;
  row_t   target_base;

  always_comb begin
    target_limb = target_q + ((target_q >= issue_block.gap_at) ? issue_block.gap : '0);
    target_base = issue_block.dst_row;
    if (issue_block.mode == BMODE_IP) begin
      target_limb = '0;
      if (target_q[0]) begin
        target_base = issue_block.dst2_row;
      end
    end
  end

  assign meta_we_o = issue && target_start;
  assign meta_slot_o = result_alloc_q;
  assign meta_o = '{
          row: target_base + (row_t'(target_limb) << issue_block.limb_shift) + issue_block.row,
          ctx: issue_block.ctx,
          last: issue_block.last && target_last
      };

  // ---------------------------------------------------------------------------
  // Buffer ownership
  // ---------------------------------------------------------------------------

  logic block_filled;
  logic lift_filled;
  logic block_released;

  // Lift and inner-product blocks have no estimate, so they are complete once
  // their last row is written to its buffer.
  assign block_filled   = front_last_i.valid && front_last_i.block_last && front_last_i.high
      && !(front_last_i.mode inside {BMODE_LIFT, BMODE_IP});
  assign lift_filled = front_z_i.valid && front_z_i.block_last && front_z_i.high
      && (front_z_i.mode inside {BMODE_LIFT, BMODE_IP});
  assign block_released = issue && high_q && term_last && target_last;
  assign term_left = term_count - term_q;

  // Within a target the terms issue every cycle, so the cycles left are known.
  assign claim_window_o = full_q[back_block_q[1:0]] && target_last && (!target_start || issue)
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
        full_q[back_block_q[1:0]] <= 1'b0;
      end
    end
  end

  // buffers are taken in turn, block number mod BUFFERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_buffer_q <= '0;
    end else if (block_released) begin
      back_buffer_q <= (back_buffer_q == 2'(BUFFERS - 1)) ? '0 : back_buffer_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Constant requests of the terms
  // ---------------------------------------------------------------------------

  always_comb begin
    mac_const_req_o       = '0;
    mac_const_req_o.valid = issue && !high_q && (term_kind == TERM_SRC);
    mac_const_req_o.tag   = issue_block.tag;
    mac_const_req_o.src   = term_q;
    mac_const_req_o.dst   = target_q;
    dst_const_req_o       = '0;
    dst_const_req_o.valid = issue && target_start;
    dst_const_req_o.tag   = issue_block.tag;
    dst_const_req_o.dst   = target_q;
    if (issue_block.mode == BMODE_IP) begin
      mac_const_req_o.valid = 1'b0;
    end
  end

  assign issue_o        = issue;
  assign target_start_o = target_start;
  assign high_o         = high_q;
  assign block_o        = back_block_q;
  assign buffer_o       = back_buffer_q;
  assign issue_block_o  = issue_block;
  assign term_o         = term_q;
  assign target_o       = target_q;
  assign term_kind_o    = term_kind;
  assign back_o         = back_in;
  assign full_o         = full_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  back_from_full_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> full_q[back_block_q[1:0]]);

  back_buffer_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(back_buffer_q) < BUFFERS);

  no_matrix_constant_in_inner_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue && issue_block.mode == BMODE_IP) |-> !mac_const_req_o.valid);

  mac_constant_of_issued_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mac_const_req_o.valid |-> (mac_const_req_o.src < issue_block.src_count)
    && (mac_const_req_o.dst < issue_block.dst_count));

  // one request per target, at least two cycles apart
  target_constant_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dst_const_req_o.valid |=> !dst_const_req_o.valid);
`endif

endmodule

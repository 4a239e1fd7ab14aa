// =============================================================================
// rp_cmd_expand.sv : command to micro-operation expansion
// =============================================================================

module rp_cmd_expand
  import rp_pkg::*;
  import rp_cmd_pkg::*;
#(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    localparam int unsigned HDR_W   = $bits(rp_uop_hdr_t),
    localparam int unsigned LANE_W  = $bits(rp_lane_uop_t) - HDR_W,
    localparam int unsigned CSR_W   = $bits(rp_csr_uop_t) - HDR_W,
    localparam int unsigned BCONV_W = $bits(rp_bconv_uop_t) - HDR_W,
    localparam int unsigned STREAM_W = $bits(rp_stream_uop_t) - HDR_W,
    localparam int unsigned AUTO_W  = $bits(rp_auto_uop_t) - HDR_W,
    localparam int unsigned LINK_W  = $bits(rp_link_uop_t) - HDR_W
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       job_valid_i,
    input  rp_cmd_job_t                job_i,
    output logic                       job_ready_o,
    output logic        [RP_UNITS-1:0] push_o,
    output rp_uop_hdr_t                push_hdr_o,
    output logic        [  LANE_W-1:0] push_lane_o,
    output logic        [   CSR_W-1:0] push_csr_o,
    output logic        [ BCONV_W-1:0] push_bconv_o,
    output logic        [STREAM_W-1:0] push_stream_o,
    output logic        [  AUTO_W-1:0] push_auto_o,
    output logic        [  LINK_W-1:0] push_link_o,
    input  logic        [RP_UNITS-1:0] push_ready_i,
    output logic                       emit_o,
    output logic        [RP_CTX_W-1:0] emit_ctx_o,
    output rp_unit_e                   emit_unit_o,
    output logic        [RP_EVT_W-1:0] emit_events_o,
    output logic                       emit_last_o,
    output rp_mrd_req_t                rec_rd_req_o,
    input  rp_mrd_rsp_t                rec_rd_rsp_i,
    output logic                       close_o,
    output logic        [RP_CTX_W-1:0] close_ctx_o,
    output logic                       finish_o,
    output logic        [RP_CTX_W-1:0] finish_ctx_o,
    output rp_err_t                    fail_o,
    output rp_invalid_e                fail_detail_o,
    output rp_cmd_raised_t             raised_o
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic                                             active;
  logic                                             fire;
  logic                                             last;
  logic                                             take;
  logic                                             take_program;
  logic                                             take_ksw;

  // conversion programs
  logic                                             program_busy;
  logic                                             program_fire;
  logic                                             program_last;
  rp_unit_e                                         program_unit;
  rp_uop_hdr_t                                      program_hdr;
  /* verilator lint_off UNUSEDSIGNAL */  // the queues take the header apart
  rp_lane_uop_t                                     program_lane;
  rp_bconv_uop_t                                    program_bconv;
  rp_csr_uop_t                                      program_csr;
  rp_link_uop_t                                     program_link;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             program_finish;

  // key switching
  logic                                             ksw_busy;
  logic                                             ksw_fire;
  logic                                             ksw_last;
  rp_unit_e                                         ksw_unit;
  rp_uop_hdr_t                                      ksw_hdr;
  logic          [          RP_EVT_W-1:0]           ksw_events;
  /* verilator lint_off UNUSEDSIGNAL */
  rp_lane_uop_t                                     ksw_lane;
  rp_bconv_uop_t                                    ksw_bconv;
  rp_csr_uop_t                                      ksw_csr;
  rp_stream_uop_t                                   ksw_stream;
  rp_auto_uop_t                                     ksw_auto;
  /* verilator lint_on UNUSEDSIGNAL */

  // Jobs are taken in order, and the walker and the two program sequencers
  // never push in the same cycle. A limb-wise job may start at any point of a
  // key switch or a conversion program, because the scoreboard let both
  // issue, so they share no handle, row or memory range. The walker then has
  // the pushes to itself until its last micro-operation, and the program
  // resumes after it.
  assign take = job_valid_i && (!active || (fire && last)) &&
                (!program_busy || program_last || job_i.prog == PROG_NONE) &&
                (!ksw_busy || ksw_last || job_i.prog == PROG_NONE);
  assign take_program = take && (job_i.prog != PROG_NONE) && (job_i.prog != PROG_KSW);
  assign take_ksw = take && (job_i.prog == PROG_KSW);

  assign job_ready_o = take;

  rp_cmd_program u_program (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (take_program),
      .job_i       (job_i),
      .busy_o      (program_busy),
      .push_ready_i(active ? '0 : push_ready_i),
      .fire_o      (program_fire),
      .last_o      (program_last),
      .unit_o      (program_unit),
      .hdr_o       (program_hdr),
      .lane_o      (program_lane),
      .bconv_o     (program_bconv),
      .csr_o       (program_csr),
      .link_o      (program_link),
      .finish_o    (program_finish)
  );

  // a partitioned rescale whose last steps push nothing ends without a push
  assign finish_o     = program_finish;
  assign finish_ctx_o = program_hdr.ctx;
  assign push_link_o  = program_link[LINK_W-1:0];

  rp_cmd_ksw #(
      .CFG(CFG)
  ) u_ksw (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (take_ksw),
      .job_i        (job_i),
      .busy_o       (ksw_busy),
      .rec_rd_req_o (rec_rd_req_o),
      .rec_rd_rsp_i (rec_rd_rsp_i),
      .push_ready_i (active ? '0 : push_ready_i),
      .fire_o       (ksw_fire),
      .last_o       (ksw_last),
      .unit_o       (ksw_unit),
      .hdr_o        (ksw_hdr),
      .events_o     (ksw_events),
      .lane_o       (ksw_lane),
      .bconv_o      (ksw_bconv),
      .csr_o        (ksw_csr),
      .stream_o     (ksw_stream),
      .auto_o       (ksw_auto),
      .close_o      (close_o),
      .fail_o       (fail_o),
      .fail_detail_o(fail_detail_o),
      .raised_o     (raised_o)
  );

  assign close_ctx_o = fail_o.ctx;

  // ---------------------------------------------------------------------------
  // Walker of limb-wise commands
  // ---------------------------------------------------------------------------

  rp_unit_e     walk_unit;
  logic         [RP_CTX_W-1:0] walk_ctx;
  rp_uop_hdr_t  hdr;
  /* verilator lint_off UNUSEDSIGNAL */  // the queues take the header apart; loads and stores walk apart
  rp_dma_uop_t  dma;
  rp_lane_uop_t lane;
  rp_csr_uop_t  csr;
  /* verilator lint_on UNUSEDSIGNAL */

  rp_cmd_walk u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .take_i      (take),
      .run_i       (!take_program && !take_ksw),
      .job_i       (job_i),
      .push_ready_i(push_ready_i),
      .active_o    (active),
      .fire_o      (fire),
      .last_o      (last),
      .unit_o      (walk_unit),
      .ctx_o       (walk_ctx),
      .hdr_o       (hdr),
      .dma_o       (dma),
      .lane_o      (lane),
      .csr_o       (csr)
  );

  logic [RP_CMD_UNIT_SLOTS-1:0] push_slots;

  // Unit values past UNIT_NONE land in slots that are dropped, so the index
  // stays in range.
  always_comb begin
    push_slots               = '0;
    push_slots[walk_unit]    = fire;
    push_slots[program_unit] = push_slots[program_unit] | program_fire;
    push_slots[ksw_unit]     = push_slots[ksw_unit] | ksw_fire;
  end

  assign push_o = push_slots[RP_UNITS-1:0];

  always_comb begin
    if (active) begin
      push_hdr_o    = hdr;
      push_lane_o   = lane[LANE_W-1:0];
      push_csr_o    = csr[CSR_W-1:0];
      push_bconv_o  = program_bconv[BCONV_W-1:0];
      emit_ctx_o    = walk_ctx;
      emit_unit_o   = walk_unit;
      emit_events_o = RP_EVT_W'(1);
      emit_last_o   = last;
    end else if (ksw_busy) begin
      push_hdr_o    = ksw_hdr;
      push_lane_o   = ksw_lane[LANE_W-1:0];
      push_csr_o    = ksw_csr[CSR_W-1:0];
      push_bconv_o  = ksw_bconv[BCONV_W-1:0];
      emit_ctx_o    = ksw_hdr.ctx;
      emit_unit_o   = ksw_unit;
      emit_events_o = ksw_events;
      emit_last_o   = ksw_last;
    end else begin
      push_hdr_o    = program_hdr;
      push_lane_o   = program_lane[LANE_W-1:0];
      push_csr_o    = program_csr[CSR_W-1:0];
      push_bconv_o  = program_bconv[BCONV_W-1:0];
      emit_ctx_o    = program_hdr.ctx;
      emit_unit_o   = program_unit;
      emit_events_o = RP_EVT_W'(1);
      emit_last_o   = program_last;
    end
  end

  assign push_stream_o = ksw_stream[STREAM_W-1:0];
  assign push_auto_o   = ksw_auto[AUTO_W-1:0];
  assign emit_o        = fire || program_fire || ksw_fire;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(push_o));
  no_row_jobs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push_o[UNIT_DMA_CT]);
  one_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(active && program_fire) && !(active && ksw_fire) && !(program_fire && ksw_busy));
  pass_only_walks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take && ((ksw_busy && !ksw_last) || (program_busy && !program_last))) |->
      (!take_program && !take_ksw));
  ksw_yields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active |-> !ksw_fire);
  bconv_in_programs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_o[UNIT_BCONV] |-> (program_fire || ksw_fire));
  walker_without_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> (hdr.wait_unit == UNIT_NONE));

  // Micro-operations of the program so far, per unit. A wait must count
  // events of micro-operations already pushed, of its own context.
  logic [RP_UNITS-1:0][RP_EVT_W:0] pushed_q;
  logic                            program_push;

  assign program_push = program_fire || ksw_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
    end else if (take_program || take_ksw) begin
      pushed_q <= '0;
    end else begin
      for (int unit = 0; unit < RP_UNITS; unit++) begin
        pushed_q[unit] <= pushed_q[unit] +
                          ((push_o[unit] && program_push) ? (RP_EVT_W + 1)'(emit_events_o) : '0);
      end
    end
  end

  // exchanges are counted against the open of the context, not against pushes
  wait_points_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (emit_o && push_hdr_o.wait_unit != UNIT_NONE && push_hdr_o.wait_unit != UNIT_LINK_RX) |->
      ((RP_EVT_W + 1)'(push_hdr_o.wait_count) <= pushed_q[push_hdr_o.wait_unit] &&
       push_hdr_o.wait_count != '0));
  wait_own_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_o |-> (push_hdr_o.ctx == emit_ctx_o));
  counts_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    program_push |-> (pushed_q[emit_unit_o] < (RP_EVT_W + 1)'((1 << RP_EVT_W) - 1)));
`endif

endmodule

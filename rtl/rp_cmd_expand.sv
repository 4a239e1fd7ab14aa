// =============================================================================
// rp_cmd_expand.sv : command to micro-operation expansion
// =============================================================================

module rp_cmd_expand
  import rp_pkg::*;
  import rp_cmd_pkg::*;
#(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    localparam int unsigned HDR_W   = $bits(rp_uop_hdr_t),
    localparam int unsigned DMA_W   = $bits(rp_dma_uop_t) - HDR_W,
    localparam int unsigned LANE_W  = $bits(rp_lane_uop_t) - HDR_W,
    localparam int unsigned CSR_W   = $bits(rp_csr_uop_t) - HDR_W,
    localparam int unsigned BCONV_W = $bits(rp_bconv_uop_t) - HDR_W,
    localparam int unsigned STREAM_W = $bits(rp_stream_uop_t) - HDR_W,
    localparam int unsigned AUTO_W  = $bits(rp_auto_uop_t) - HDR_W
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       job_valid_i,
    input  rp_cmd_job_t                job_i,
    output logic                       job_ready_o,
    output logic        [RP_UNITS-1:0] push_o,
    output rp_uop_hdr_t                push_hdr_o,
    output logic        [   DMA_W-1:0] push_dma_o,
    output logic        [  LANE_W-1:0] push_lane_o,
    output logic        [   CSR_W-1:0] push_csr_o,
    output logic        [ BCONV_W-1:0] push_bconv_o,
    output logic        [STREAM_W-1:0] push_stream_o,
    output logic        [  AUTO_W-1:0] push_auto_o,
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
    output rp_err_t                    fail_o,
    output rp_invalid_e                fail_detail_o
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic                                             active_q;
  /* verilator lint_off UNUSEDSIGNAL */  // origins are copied to the row pointers
  rp_cmd_job_t                                      job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [               1:0]               poly_q;
  logic          [RP_CMD_LEVEL_W-1:0]               limb_q;
  logic          [RP_CMD_LEVEL_W-1:0]               prime_q;
  logic          [               3:0][RP_ROW_W-1:0] row_q;
  logic          [               3:0][RP_ROW_W-1:0] poly_row_q;
  logic          [  RP_CMD_IMAGE_W:0]               addr_low_q;
  logic          [RP_CMD_IMAGE_W-1:0]               addr_step_q;
  logic          [     RP_ADDR_W-1:0]               addr;

  logic                                             fire;
  logic                                             last_limb;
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
  /* verilator lint_on UNUSEDSIGNAL */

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

  // One command expands at a time, in job order, so the walker and the
  // two program sequencers never push in the same cycle. The key-switching
  // sequencer holds the expansion while it waits for its key record.
  assign fire = active_q && push_ready_i[job_q.unit];
  assign last_limb = (limb_q + 1'b1) == job_q.limbs;
  assign last = last_limb && ((poly_q + 2'd1) == job_q.polys);
  assign take = job_valid_i && (!active_q || (fire && last)) && (!program_busy || program_last) &&
                (!ksw_busy || ksw_last);
  assign take_program = take && (job_i.prog != PROG_NONE) && (job_i.prog != PROG_KSW);
  assign take_ksw = take && (job_i.prog == PROG_KSW);

  assign job_ready_o = take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (take) begin
      active_q <= !take_program && !take_ksw;
    end else if (fire && last) begin
      active_q <= 1'b0;
    end
  end

  rp_cmd_program u_program (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (take_program),
      .job_i       (job_i),
      .busy_o      (program_busy),
      .push_ready_i(push_ready_i),
      .fire_o      (program_fire),
      .last_o      (program_last),
      .unit_o      (program_unit),
      .hdr_o       (program_hdr),
      .lane_o      (program_lane),
      .bconv_o     (program_bconv),
      .csr_o       (program_csr)
  );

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
      .push_ready_i (push_ready_i),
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
      .fail_detail_o(fail_detail_o)
  );

  assign close_ctx_o = fail_o.ctx;

  // ---------------------------------------------------------------------------
  // Walk over polynomials and limbs
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (take) begin
      job_q       <= job_i;
      poly_q      <= '0;
      limb_q      <= '0;
      prime_q     <= (job_i.level == '0) ? job_i.q_count : '0;
      row_q       <= job_i.origin;
      poly_row_q  <= job_i.origin;
      addr_low_q  <= {1'b0, job_i.addr[RP_CMD_IMAGE_W-1:0]};
      addr_step_q <= RP_CMD_IMAGE_W'(1) << job_i.addr_shift;
    end else if (fire) begin
      addr_low_q <= addr_low_q + {1'b0, addr_step_q};
      if (last_limb) begin
        poly_q  <= poly_q + 2'd1;
        limb_q  <= '0;
        prime_q <= (job_q.level == '0) ? job_q.q_count : '0;
        for (int operand = 0; operand < 4; operand++) begin
          poly_row_q[operand] <= poly_row_q[operand] + job_q.stride[operand];
          row_q[operand]      <= poly_row_q[operand] + job_q.stride[operand];
        end
      end else begin
        limb_q  <= limb_q + 1'b1;
        prime_q <= ((limb_q + 1'b1) == job_q.level) ? job_q.q_count : prime_q + 1'b1;
        for (int operand = 0; operand < 4; operand++) begin
          row_q[operand] <= row_q[operand] + job_q.row_step;
        end
      end
    end
  end

  // A job stays inside one memory image, so the address adds to its low bits
  // and carries at most once, into the upper bits plus one from decode.
  assign addr = {
    addr_low_q[RP_CMD_IMAGE_W] ? job_q.addr_high_inc : job_q.addr[RP_ADDR_W-1:RP_CMD_IMAGE_W],
    addr_low_q[RP_CMD_IMAGE_W-1:0]
  };

  // ---------------------------------------------------------------------------
  // Micro-operation
  // ---------------------------------------------------------------------------

  // the queues keep the header apart from the body
  rp_uop_hdr_t  hdr;
  /* verilator lint_off UNUSEDSIGNAL */
  rp_dma_uop_t  dma;
  rp_lane_uop_t lane;
  rp_csr_uop_t  csr;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    hdr            = '0;
    hdr.ctx        = job_q.ctx;
    hdr.skip       = 1'b0;
    hdr.wait_unit  = UNIT_NONE;
    hdr.wait_count = '0;

    dma            = '0;
    dma.hdr        = hdr;
    dma.write      = job_q.write;
    dma.addr       = addr;
    dma.row        = row_q[OPD_A];
    dma.log_n      = job_q.log_n;

    lane           = '0;
    lane.hdr       = hdr;
    lane.op        = job_q.op;
    lane.set       = job_q.set;
    lane.prime     = RP_PRIME_W'(prime_q);
    lane.log_n     = job_q.log_n;
    lane.src_a     = row_q[OPD_A];
    lane.src_b     = job_q.use_b ? row_q[OPD_B] : '0;
    lane.src_c     = job_q.use_c ? row_q[OPD_C] : '0;
    lane.dst       = row_q[OPD_D];
    lane.constant  = '0;

    csr            = '0;
    csr.hdr        = hdr;
    csr.op         = CSR_BASIS;
    csr.set        = job_q.set;
    csr.addr       = job_q.addr;
  end

  always_comb begin
    push_o               = '0;
    push_o[job_q.unit]   = fire;
    push_o[program_unit] = push_o[program_unit] | program_fire;
    push_o[ksw_unit]     = push_o[ksw_unit] | ksw_fire;
  end

  always_comb begin
    if (active_q) begin
      push_hdr_o    = hdr;
      push_lane_o   = lane[LANE_W-1:0];
      push_csr_o    = csr[CSR_W-1:0];
      push_bconv_o  = program_bconv[BCONV_W-1:0];
      emit_ctx_o    = job_q.ctx;
      emit_unit_o   = job_q.unit;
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

  assign push_dma_o    = dma[DMA_W-1:0];
  assign push_stream_o = ksw_stream[STREAM_W-1:0];
  assign push_auto_o   = ksw_auto[AUTO_W-1:0];
  assign emit_o        = fire || program_fire || ksw_fire;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  job_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q |-> (job_q.polys != '0 && job_q.limbs != '0 && job_q.unit != UNIT_NONE));
  one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(push_o));
  csr_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fire && job_q.unit == UNIT_CSR) |-> last);
  one_carry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire |-> !(addr_low_q[RP_CMD_IMAGE_W] && (addr_low_q + {1'b0, addr_step_q}) < addr_low_q));
  one_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(active_q && program_busy) && !(active_q && ksw_busy) && !(program_fire && ksw_busy));
  bconv_in_programs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_o[UNIT_BCONV] |-> (program_fire || ksw_fire));
  walker_without_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> (hdr.wait_unit == UNIT_NONE));

  // Micro-operations of the command so far, per unit. A wait must count
  // events of micro-operations already pushed, of its own context.
  logic [RP_UNITS-1:0][RP_EVT_W:0] pushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
    end else if (take) begin
      pushed_q <= '0;
    end else begin
      for (int unit = 0; unit < RP_UNITS; unit++) begin
        pushed_q[unit] <= pushed_q[unit] + (push_o[unit] ? (RP_EVT_W + 1)'(emit_events_o) : '0);
      end
    end
  end

  wait_points_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (emit_o && push_hdr_o.wait_unit != UNIT_NONE) |->
      ((RP_EVT_W + 1)'(push_hdr_o.wait_count) <= pushed_q[push_hdr_o.wait_unit] &&
       push_hdr_o.wait_count != '0));
  wait_own_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_o |-> (push_hdr_o.ctx == emit_ctx_o));
  counts_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit_o |-> (pushed_q[emit_unit_o] < (RP_EVT_W + 1)'((1 << RP_EVT_W) - 1)));
`endif

endmodule

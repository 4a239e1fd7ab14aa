// =============================================================================
// rp_cmd.sv : command unit
// =============================================================================

module rp_cmd
  import rp_pkg::*;
  import rp_cmd_pkg::*;
#(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL
) (
    input  logic                                          clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions use the reset as a disable
    input  logic                                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rp_pkg::rp_ring_cfg_t                          ring_i,
    output rp_pkg::rp_cmd_status_t                        status_o,
    input  rp_pkg::rp_set_info_t   [        CFG.sets-1:0] set_info_i,
    input  logic                   [                63:0] cycle_i,
    output rp_pkg::rp_mrd_req_t                           desc_rd_req_o,
    input  rp_pkg::rp_mrd_rsp_t                           desc_rd_rsp_i,
    output rp_pkg::rp_mwr_req_t                           cpl_wr_req_o,
    input  rp_pkg::rp_mwr_rsp_t                           cpl_wr_rsp_i,
    output logic                                          ct_uop_valid_o,
    output rp_pkg::rp_dma_uop_t                           ct_uop_o,
    input  logic                                          ct_uop_ready_i,
    output logic                                          key_uop_valid_o,
    output rp_pkg::rp_stream_uop_t                        key_uop_o,
    input  logic                                          key_uop_ready_i,
    output logic                                          prng_uop_valid_o,
    output rp_pkg::rp_stream_uop_t                        prng_uop_o,
    input  logic                                          prng_uop_ready_i,
    output logic                                          auto_uop_valid_o,
    output rp_pkg::rp_auto_uop_t                          auto_uop_o,
    input  logic                                          auto_uop_ready_i,
    output rp_pkg::rp_mrd_req_t                           rec_rd_req_o,
    input  rp_pkg::rp_mrd_rsp_t                           rec_rd_rsp_i,
    output logic                   [  rp_pkg::RP_CTX-1:0] ctx_abort_o,
    output logic                                          lane_uop_valid_o,
    output rp_pkg::rp_lane_uop_t                          lane_uop_o,
    input  logic                                          lane_uop_ready_i,
    output logic                                          walk_uop_valid_o,
    output rp_pkg::rp_lane_uop_t                          walk_uop_o,
    input  logic                                          walk_uop_ready_i,
    output logic                                          csr_uop_valid_o,
    output rp_pkg::rp_csr_uop_t                           csr_uop_o,
    input  logic                                          csr_uop_ready_i,
    output logic                                          bconv_uop_valid_o,
    output rp_pkg::rp_bconv_uop_t                         bconv_uop_o,
    input  logic                                          bconv_uop_ready_i,
    input  rp_pkg::rp_done_t       [rp_pkg::RP_UNITS-1:0] done_i,
    input  rp_pkg::rp_err_t        [rp_pkg::RP_UNITS-1:0] err_i,
    input  logic                                          dma_idle_i,
    input  rp_pkg::rp_link_cfg_t                          link_cfg_i,
    output logic                   [                15:0] seq_next_o,
    output rp_pkg::rp_link_open_t                         link_open_o,
    input  logic                                          link_open_ready_i,
    output logic                                          link_uop_valid_o,
    output rp_pkg::rp_link_uop_t                          link_uop_o,
    input  logic                                          link_uop_ready_i
);

  localparam int unsigned EVT_UNITS = RP_UNITS - 1;
  localparam int unsigned HDR_W = $bits(rp_uop_hdr_t);
  localparam int unsigned LANE_W = $bits(rp_lane_uop_t) - HDR_W;
  localparam int unsigned CSR_W = $bits(rp_csr_uop_t) - HDR_W;
  localparam int unsigned BCONV_W = $bits(rp_bconv_uop_t) - HDR_W;
  localparam int unsigned STREAM_W = $bits(rp_stream_uop_t) - HDR_W;
  localparam int unsigned AUTO_W = $bits(rp_auto_uop_t) - HDR_W;
  localparam int unsigned LINK_W = $bits(rp_link_uop_t) - HDR_W;

  // ---------------------------------------------------------------------------
  // Fetch
  // ---------------------------------------------------------------------------

  logic                     desc_valid;
  logic [RP_CMD_DESC_W-1:0] desc;
  logic [    RP_PSEQ_W-1:0] desc_seq;
  logic [             15:0] desc_tag;
  logic [    RP_PSEQ_W-1:0] seq_offset;
  rp_ring_cfg_t             ring;
  logic                     desc_ready;
  logic                     fetch_error;
  logic [             31:0] fetch_err_index;
  logic                     fetch_busy;
  logic [             31:0] retired;

  rp_cmd_fetch u_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ring_i           (ring),
      .link_cfg_i       (link_cfg_i),
      .retired_i        (retired),
      .desc_rd_req_o    (desc_rd_req_o),
      .desc_rd_rsp_i    (desc_rd_rsp_i),
      .desc_valid_o     (desc_valid),
      .desc_o           (desc),
      .desc_seq_o       (desc_seq),
      .desc_tag_o       (desc_tag),
      .seq_offset_o     (seq_offset),
      .desc_ready_i     (desc_ready),
      .fetch_error_o    (fetch_error),
      .fetch_err_index_o(fetch_err_index),
      .busy_o           (fetch_busy)
  );

  // ---------------------------------------------------------------------------
  // Decode, handles and scoreboard
  // ---------------------------------------------------------------------------

  logic                                                 handle_read;
  logic           [               2:0][RP_HANDLE_W-1:0] handle_read_id;
  rp_cmd_meta_t   [               2:0]                  handle_meta;
  logic           [    RP_HANDLES-1:0]                  handle_valid;
  logic           [    RP_HANDLES-1:0][            2:0] handle_poison;
  rp_cmd_poison_t                                       issue_poison;
  rp_cmd_poison_t                                       free_poison;
  logic           [    RP_HANDLES-1:0][RP_CMD_LEVEL_W-1:0] handle_alpha;
  rp_cmd_alpha_t                                        free_alpha;

  logic                                                 cand_valid;
  rp_cmd_issue_t                                        cand;
  logic                                                 issue;
  logic           [      RP_CTX_W-1:0]                  issue_ctx;
  logic                                                 job_ready;
  logic                                                 free;
  logic           [      RP_CTX_W-1:0]                  free_ctx;
  logic           [RP_CTX_COUNT_W-1:0]                  in_flight;
  logic                                                 src_pending;
  logic           [        RP_CTX-1:0]                  issue_parents;
  logic                                                 retire_empty;

  rp_cmd_decode #(
      .CFG(CFG)
  ) u_decode (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .desc_valid_i (desc_valid),
      .desc_i       (desc),
      .desc_seq_i   (desc_seq),
      .desc_tag_i   (desc_tag),
      .desc_ready_o (desc_ready),
      .set_info_i   (set_info_i),
      .read_o       (handle_read),
      .read_handle_o(handle_read_id),
      .read_meta_i  (handle_meta),
      .valid_i      (handle_valid),
      .poison_i     (handle_poison),
      .alpha_i      (handle_alpha),
      .cand_valid_o (cand_valid),
      .cand_o       (cand),
      .src_pending_i(src_pending),
      .issue_i      (issue)
  );

  always_comb begin
    issue_poison       = cand.poison;
    issue_poison.valid = issue && cand.poison.valid;
  end

  rp_cmd_handles u_handles (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_i        (handle_read),
      .read_handle_i (handle_read_id),
      .read_meta_o   (handle_meta),
      .write_i       (issue && cand.meta_write),
      .write_handle_i(cand.meta_handle),
      .write_meta_i  (cand.meta),
      .drop_i        (issue && cand.drop),
      .drop_handle_i (cand.drop_handle),
      .issue_poison_i(issue_poison),
      .free_poison_i (free_poison),
      .alpha_write_i (free_alpha),
      .valid_o       (handle_valid),
      .poison_o      (handle_poison),
      .alpha_o       (handle_alpha)
  );

  rp_cmd_sb u_sb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cand_valid_i   (cand_valid),
      .cand_fp_i      (cand.fp),
      .cand_convert_i (cand.job.unit == UNIT_BCONV),
      .halt_i         (ring.halt),
      .job_ready_i    (job_ready),
      .retire_empty_i (retire_empty),
      .issue_o        (issue),
      .issue_ctx_o    (issue_ctx),
      .free_i         (free),
      .free_ctx_i     (free_ctx),
      .src_pending_o  (src_pending),
      .issue_parents_o(issue_parents),
      .in_flight_o    (in_flight)
  );

  // ---------------------------------------------------------------------------
  // Expansion
  // ---------------------------------------------------------------------------

  rp_cmd_job_t issue_job;
  logic        row_job;
  logic        lane_job;
  logic        main_ready;
  logic        open_free;
  logic        row_ready;
  logic        lane_ready;
  logic        job_valid;
  rp_cmd_job_t job;
  logic        job_take;

  always_comb begin
    issue_job     = cand.job;
    issue_job.ctx = issue_ctx;
  end

  // Loads and stores, and the transforms and element-wise commands, are walked
  // apart from the other commands, so that a key switch or a conversion ahead
  // of them does not hold up the ciphertext port or the lanes. The scoreboard
  // orders every pair that conflicts, and a transform that passes another is
  // in the same queue, so the three job queues need no order between them.
  // Each holds a job per context.
  assign row_job   = cand.job.unit == UNIT_DMA_CT;
  assign lane_job  = cand.job.unit == UNIT_LANE;
  assign job_ready = main_ready && row_ready && lane_ready && (!cand.link.opens || open_free);

  // ---------------------------------------------------------------------------
  // Link contexts and HALT_AT
  // ---------------------------------------------------------------------------

  rp_cmd_link u_link (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .link_cfg_i       (link_cfg_i),
      .seq_offset_i     (seq_offset),
      .seq_next_o       (seq_next_o),
      .ring_i           (ring_i),
      .ring_o           (ring),
      .issue_i          (issue),
      .issue_ctx_i      (issue_ctx),
      .cand_open_i      (cand.link),
      .open_free_o      (open_free),
      .link_open_o      (link_open_o),
      .link_open_ready_i(link_open_ready_i)
  );

  rp_cmd_fifo #(
      .DEPTH (RP_CTX),
      .data_t(rp_cmd_job_t)
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (issue && cand.has_job && !row_job && !lane_job),
      .push_data_i (issue_job),
      .push_ready_o(main_ready),
      .pop_valid_o (job_valid),
      .pop_data_o  (job),
      .pop_i       (job_take)
  );

  logic        [RP_UNITS-1:0] push;
  rp_uop_hdr_t                push_hdr;
  logic        [  LANE_W-1:0] push_lane;
  logic        [   CSR_W-1:0] push_csr;
  logic        [ BCONV_W-1:0] push_bconv;
  logic        [STREAM_W-1:0] push_stream;
  logic        [  AUTO_W-1:0] push_auto;
  logic        [  LINK_W-1:0] push_link;
  logic        [RP_UNITS-1:0] push_ready;
  logic                       emit;
  logic        [RP_CTX_W-1:0] emit_ctx;
  rp_unit_e                   emit_unit;
  logic        [RP_EVT_W-1:0] emit_events;
  logic                       emit_last;
  logic                       close;
  logic        [RP_CTX_W-1:0] close_ctx;
  logic                       finish;
  logic        [RP_CTX_W-1:0] finish_ctx;
  rp_err_t                    fail;
  rp_invalid_e                fail_detail;
  rp_cmd_raised_t             raised;

  rp_cmd_expand #(
      .CFG(CFG)
  ) u_expand (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_valid_i  (job_valid),
      .job_i        (job),
      .job_ready_o  (job_take),
      .push_o       (push),
      .push_hdr_o   (push_hdr),
      .push_lane_o  (push_lane),
      .push_csr_o   (push_csr),
      .push_bconv_o (push_bconv),
      .push_stream_o(push_stream),
      .push_auto_o  (push_auto),
      .push_link_o  (push_link),
      .push_ready_i (push_ready),
      .emit_o       (emit),
      .emit_ctx_o   (emit_ctx),
      .emit_unit_o  (emit_unit),
      .emit_events_o(emit_events),
      .emit_last_o  (emit_last),
      .rec_rd_req_o (rec_rd_req_o),
      .rec_rd_rsp_i (rec_rd_rsp_i),
      .close_o      (close),
      .close_ctx_o  (close_ctx),
      .finish_o     (finish),
      .finish_ctx_o (finish_ctx),
      .fail_o       (fail),
      .fail_detail_o(fail_detail),
      .raised_o     (raised)
  );

  // ---------------------------------------------------------------------------
  // Walked jobs
  // ---------------------------------------------------------------------------

  logic                        row_fire;
  logic                        row_last;
  logic         [RP_CTX_W-1:0] row_ctx;
  rp_dma_uop_t                 row_uop;
  logic                        lane_fire;
  logic                        lane_last;
  logic         [RP_CTX_W-1:0] lane_ctx;
  rp_lane_uop_t                lane_push;
  logic                        walk_ready;

  rp_cmd_walkers u_walkers (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_i       (issue_job),
      .row_push_i  (issue && cand.has_job && row_job),
      .row_ready_o (row_ready),
      .lane_push_i (issue && cand.has_job && lane_job),
      .lane_ready_o(lane_ready),
      .ct_ready_i  (push_ready[UNIT_DMA_CT]),
      .row_fire_o  (row_fire),
      .row_last_o  (row_last),
      .row_ctx_o   (row_ctx),
      .row_uop_o   (row_uop),
      .walk_ready_i(walk_ready),
      .lane_fire_o (lane_fire),
      .lane_last_o (lane_last),
      .lane_ctx_o  (lane_ctx),
      .lane_uop_o  (lane_push)
  );

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------

  logic         [RP_CTX-1:0]                              complete;
  logic         [RP_CTX-1:0]                              poisoned;
  logic         [RP_CTX-1:0]                              tainted;
  logic         [RP_CTX-1:0]                              settled;
  rp_err_code_e [RP_CTX-1:0]                              ctx_error;
  rp_invalid_e  [RP_CTX-1:0]                              ctx_detail;
  logic         [RP_CTX-1:0][EVT_UNITS-1:0][RP_EVT_W-1:0] done_count;

  rp_cmd_ctx u_ctx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_i         (issue),
      .alloc_ctx_i     (issue_ctx),
      .alloc_expanded_i(!cand.has_job),
      .alloc_parents_i (issue_parents),
      .alloc_exchanges_i(cand.link.opens ? RP_EVT_W'(cand.link.xchgs) : '0),
      .alloc_error_i   ((cand.link.opens && cand.link.failed) ? ERR_POISON : ERR_NONE),
      .emit_i          (emit),
      .emit_ctx_i      (emit_ctx),
      .emit_unit_i     (emit_unit),
      .emit_events_i   (emit_events),
      .emit_last_i     (emit_last),
      .row_emit_i      (row_fire),
      .row_emit_ctx_i  (row_ctx),
      .row_emit_last_i (row_last),
      .lane_emit_i     (lane_fire),
      .lane_emit_ctx_i (lane_ctx),
      .lane_emit_last_i(lane_last),
      .close_i         (close),
      .close_ctx_i     (close_ctx),
      .finish_i        (finish),
      .finish_ctx_i    (finish_ctx),
      .fail_i          (fail),
      .fail_detail_i   (fail_detail),
      .done_i          (done_i),
      .err_i           (err_i),
      .free_i          (free),
      .free_ctx_i      (free_ctx),
      .complete_o      (complete),
      .poisoned_o      (poisoned),
      .tainted_o       (tainted),
      .settled_o       (settled),
      .error_o         (ctx_error),
      .detail_o        (ctx_detail),
      .done_count_o    (done_count)
  );

  // ---------------------------------------------------------------------------
  // Unit queues
  // ---------------------------------------------------------------------------

  assign ctx_abort_o = poisoned;

  rp_cmd_queues #(
      .CFG(CFG)
  ) u_queues (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (push),
      .push_hdr_i       (push_hdr),
      .push_lane_i      (push_lane),
      .push_csr_i       (push_csr),
      .push_bconv_i     (push_bconv),
      .push_stream_i    (push_stream),
      .push_auto_i      (push_auto),
      .push_link_i      (push_link),
      .push_ready_o     (push_ready),
      .row_fire_i       (row_fire),
      .row_uop_i        (row_uop),
      .lane_fire_i      (lane_fire),
      .lane_push_i      (lane_push),
      .walk_ready_o     (walk_ready),
      .open_free_i      (open_free),
      .poisoned_i       (poisoned),
      .done_count_i     (done_count),
      .ct_uop_valid_o   (ct_uop_valid_o),
      .ct_uop_o         (ct_uop_o),
      .ct_uop_ready_i   (ct_uop_ready_i),
      .key_uop_valid_o  (key_uop_valid_o),
      .key_uop_o        (key_uop_o),
      .key_uop_ready_i  (key_uop_ready_i),
      .prng_uop_valid_o (prng_uop_valid_o),
      .prng_uop_o       (prng_uop_o),
      .prng_uop_ready_i (prng_uop_ready_i),
      .auto_uop_valid_o (auto_uop_valid_o),
      .auto_uop_o       (auto_uop_o),
      .auto_uop_ready_i (auto_uop_ready_i),
      .lane_uop_valid_o (lane_uop_valid_o),
      .lane_uop_o       (lane_uop_o),
      .lane_uop_ready_i (lane_uop_ready_i),
      .walk_uop_valid_o (walk_uop_valid_o),
      .walk_uop_o       (walk_uop_o),
      .walk_uop_ready_i (walk_uop_ready_i),
      .csr_uop_valid_o  (csr_uop_valid_o),
      .csr_uop_o        (csr_uop_o),
      .csr_uop_ready_i  (csr_uop_ready_i),
      .bconv_uop_valid_o(bconv_uop_valid_o),
      .bconv_uop_o      (bconv_uop_o),
      .bconv_uop_ready_i(bconv_uop_ready_i),
      .link_uop_valid_o (link_uop_valid_o),
      .link_uop_o       (link_uop_o),
      .link_uop_ready_i (link_uop_ready_i)
  );

  // ---------------------------------------------------------------------------
  // Retirement
  // ---------------------------------------------------------------------------

  // A context frees as soon as its command has finished, and the command waits
  // for its turn in the retirement queue of rp_cmd_retire.

  rp_cmd_rec_t issue_rec;

  always_comb begin
    issue_rec             = cand.rec;
    issue_rec.start_cycle = cycle_i[31:0];
  end

  rp_cmd_retire u_retire (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ring_i           (ring),
      .cycle_i          (cycle_i),
      .rec_write_i      (issue),
      .rec_ctx_i        (issue_ctx),
      .rec_i            (issue_rec),
      .complete_i       (complete),
      .error_i          (ctx_error),
      .detail_i         (ctx_detail),
      .tainted_i        (tainted),
      .settled_i        (settled),
      .cpl_wr_req_o     (cpl_wr_req_o),
      .cpl_wr_rsp_i     (cpl_wr_rsp_i),
      .free_o           (free),
      .free_ctx_o       (free_ctx),
      .poison_o         (free_poison),
      .raised_i         (raised),
      .alpha_o          (free_alpha),
      .empty_o          (retire_empty),
      .retired_o        (retired),
      .fetch_busy_i     (fetch_busy),
      .fetch_error_i    (fetch_error),
      .fetch_err_index_i(fetch_err_index),
      .in_flight_i      (in_flight),
      .dma_idle_i       (dma_idle_i),
      .status_o         (status_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lane micro-operations of one context sit in one of the two lane queues,
  // never in both, and each leaves the queue it entered once.
  logic [RP_CTX-1:0][RP_EVT_W:0] in_lane_q;
  logic [RP_CTX-1:0][RP_EVT_W:0] in_walk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_lane_q <= '0;
      in_walk_q <= '0;
    end else begin
      for (int ctx = 0; ctx < RP_CTX; ctx++) begin
        in_lane_q[ctx] <= in_lane_q[ctx] +
                          (RP_EVT_W + 1)'(push[UNIT_LANE] && 32'(push_hdr.ctx) == ctx) -
                          (RP_EVT_W + 1)'(lane_uop_valid_o && lane_uop_ready_i && 32'(lane_uop_o.hdr.ctx) == ctx);
        in_walk_q[ctx] <= in_walk_q[ctx] +
                          (RP_EVT_W + 1)'(lane_fire && 32'(lane_push.hdr.ctx) == ctx) -
                          (RP_EVT_W + 1)'(walk_uop_valid_o && walk_uop_ready_i && 32'(walk_uop_o.hdr.ctx) == ctx);
      end
    end
  end

  for (genvar ctx = 0; ctx < RP_CTX; ctx++) begin : g_lane_queues
    lane_queues_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(in_lane_q[ctx] != '0 && in_walk_q[ctx] != '0));
    lane_queue_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !in_lane_q[ctx][RP_EVT_W] && !in_walk_q[ctx][RP_EVT_W]);
    lane_queues_empty_at_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (free && 32'(free_ctx) == ctx) |-> (in_lane_q[ctx] == '0 && in_walk_q[ctx] == '0));
  end


  no_issue_in_halt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring.halt |-> !issue);
  no_unit_none :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push[UNIT_NONE]);
  streams_for_keyswitch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (push[UNIT_DMA_KEY] || push[UNIT_PRNG] || push[UNIT_AUTO]) |-> u_expand.ksw_fire);
  one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(push));
  lanes_walked_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push[UNIT_LANE] && u_expand.fire));
  job_queues_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue && cand.has_job) |-> (cand.job.unit != UNIT_LANE || cand.job.prog == PROG_NONE));
  // A stream micro-operation waits only while the stream of its own ksw has not started. From its
  // first wait on that stream's events, the ksw leaves at least 7 conversion steps stuck in the
  // conversion queue, and each later ksw at least 10, so that queue refuses pushes before the key
  // or generator queue can.
  stream_queues_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_ready[UNIT_DMA_KEY] && push_ready[UNIT_PRNG]);
  rows_walked_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push[UNIT_DMA_CT]);
  job_queues_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> (main_ready && row_ready && lane_ready));
  bconv_for_conversions :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue && cand.has_job && cand.job.unit == UNIT_BCONV) |-> (cand.job.prog != PROG_NONE));
  abort_is_poison :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_abort_o == poisoned);
  drop_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue && cand.drop) |-> (cand.meta_write && cand.drop_handle != cand.meta_handle));
  // Raised handles, followed apart from the handle table: only an hrot reads
  // one, as its src_b, and only once its hoist has written alpha.
  logic [RP_HANDLES-1:0] ref_raised_q;
  logic [RP_HANDLES-1:0] ref_alpha_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_raised_q    <= '0;
      ref_alpha_due_q <= '0;
    end else begin
      if (free_alpha.valid) begin
        ref_alpha_due_q[free_alpha.handle] <= 1'b0;
      end
      if (issue && cand.drop) begin
        ref_raised_q[cand.drop_handle]    <= 1'b0;
        ref_alpha_due_q[cand.drop_handle] <= 1'b0;
      end
      if (issue && cand.meta_write) begin
        ref_raised_q[cand.meta_handle]    <= cand.meta.raised;
        ref_alpha_due_q[cand.meta_handle] <= cand.meta.raised;
      end
    end
  end

  raised_read_by_hrot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue && cand.has_job) |->
      !(cand.fp.read_a.valid && ref_raised_q[cand.fp.read_a.handle]) &&
      ((cand.fp.read_b.valid && ref_raised_q[cand.fp.read_b.handle]) == cand.job.hrot));
  hrot_after_alpha :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue && cand.has_job && cand.job.hrot) |->
      !ref_alpha_due_q[cand.fp.read_b.handle] &&
      (cand.job.raised_alpha == handle_alpha[cand.fp.read_b.handle]));
  alpha_into_raised :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_alpha.valid |-> ref_raised_q[free_alpha.handle] && ref_alpha_due_q[free_alpha.handle]);
  raised_jobs_keyed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue && cand.has_job && (cand.job.hoist || cand.job.hrot)) |->
      (cand.job.prog == PROG_KSW && !cand.job.automorphism && !(cand.job.hoist && cand.job.hrot)));

  // The fetch window bounds the commands between issue and retirement, so the
  // retirement queue always has a slot for the next issue.
  logic [31:0] queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      queued_q <= queued_q + 32'(issue) - 32'(cpl_wr_req_o.valid && cpl_wr_rsp_i.ready);
    end
  end

  retire_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> (queued_q < RP_CMD_AHEAD));
  idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (status_o.idle && ring.halt) |-> (!desc_rd_req_o.valid && !cpl_wr_req_o.valid && !ct_uop_valid_o &&
                       !lane_uop_valid_o && !walk_uop_valid_o && !csr_uop_valid_o && !bconv_uop_valid_o && !issue &&
                       !key_uop_valid_o && !prng_uop_valid_o && !auto_uop_valid_o &&
                       !rec_rd_req_o.valid && !link_uop_valid_o));
  sends_of_programs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push[UNIT_LINK_TX] |-> u_expand.program_fire);
`endif

endmodule

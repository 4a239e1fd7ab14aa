// =============================================================================
// rp_cmd_queues.sv : micro-operation queues of the units
// =============================================================================

module rp_cmd_queues
  import rp_pkg::*;
  import rp_cmd_pkg::*;
#(
    parameter  rp_pkg::rp_cfg_t CFG       = rp_pkg::RP_CFG_W64_FULL,
    localparam int unsigned     EVT_UNITS = RP_UNITS - 1,
    localparam int unsigned     HDR_W     = $bits(rp_uop_hdr_t),
    localparam int unsigned     DMA_W     = $bits(rp_dma_uop_t) - HDR_W,
    localparam int unsigned     LANE_W    = $bits(rp_lane_uop_t) - HDR_W,
    localparam int unsigned     CSR_W     = $bits(rp_csr_uop_t) - HDR_W,
    localparam int unsigned     BCONV_W   = $bits(rp_bconv_uop_t) - HDR_W,
    localparam int unsigned     STREAM_W  = $bits(rp_stream_uop_t) - HDR_W,
    localparam int unsigned     AUTO_W    = $bits(rp_auto_uop_t) - HDR_W,
    localparam int unsigned     LINK_W    = $bits(rp_link_uop_t) - HDR_W
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // ct rows come walked, and UNIT_NONE never pushes
    input  logic         [RP_UNITS-1:0]                            push_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  rp_uop_hdr_t                                            push_hdr_i,
    input  logic         [  LANE_W-1:0]                            push_lane_i,
    input  logic         [   CSR_W-1:0]                            push_csr_i,
    input  logic         [ BCONV_W-1:0]                            push_bconv_i,
    input  logic         [STREAM_W-1:0]                            push_stream_i,
    input  logic         [  AUTO_W-1:0]                            push_auto_i,
    input  logic         [  LINK_W-1:0]                            push_link_i,
    output logic         [RP_UNITS-1:0]                            push_ready_o,
    input  logic                                                   row_fire_i,
    input  rp_dma_uop_t                                            row_uop_i,
    input  logic                                                   lane_fire_i,
    input  rp_lane_uop_t                                           lane_push_i,
    output logic                                                   walk_ready_o,
    input  logic                                                   open_free_i,
    input  logic         [  RP_CTX-1:0]                            poisoned_i,
    input  logic         [  RP_CTX-1:0][EVT_UNITS-1:0][RP_EVT_W-1:0] done_count_i,
    output logic                                                   ct_uop_valid_o,
    output rp_dma_uop_t                                            ct_uop_o,
    input  logic                                                   ct_uop_ready_i,
    output logic                                                   key_uop_valid_o,
    output rp_stream_uop_t                                         key_uop_o,
    input  logic                                                   key_uop_ready_i,
    output logic                                                   prng_uop_valid_o,
    output rp_stream_uop_t                                         prng_uop_o,
    input  logic                                                   prng_uop_ready_i,
    output logic                                                   auto_uop_valid_o,
    output rp_auto_uop_t                                           auto_uop_o,
    input  logic                                                   auto_uop_ready_i,
    output logic                                                   lane_uop_valid_o,
    output rp_lane_uop_t                                           lane_uop_o,
    input  logic                                                   lane_uop_ready_i,
    output logic                                                   walk_uop_valid_o,
    output rp_lane_uop_t                                           walk_uop_o,
    input  logic                                                   walk_uop_ready_i,
    output logic                                                   csr_uop_valid_o,
    output rp_csr_uop_t                                            csr_uop_o,
    input  logic                                                   csr_uop_ready_i,
    output logic                                                   bconv_uop_valid_o,
    output rp_bconv_uop_t                                          bconv_uop_o,
    input  logic                                                   bconv_uop_ready_i,
    output logic                                                   link_uop_valid_o,
    output rp_link_uop_t                                           link_uop_o,
    input  logic                                                   link_uop_ready_i
);

  localparam int unsigned WALK_W = LANE_W - 1 - 64;  // no lookup flag or constant

  // A limb-wise command of the largest shape fits in a row queue. A
  // conversion pushes at most 2 c + 1 = 7 basis conversion micro-operations
  // and may fill the lane queue, which only stalls the expansion, because
  // every wait points at a micro-operation pushed before it. Key switching
  // fills the lane, bconv and auto queues the same way.
  localparam int unsigned ROW_DEPTH = 1 << rp_clog2(3 * CFG.limbs_max);
  localparam int unsigned LANE_DEPTH = 1 << rp_clog2(6 * CFG.limbs_max + 3);
  localparam int unsigned WALK_DEPTH = ROW_DEPTH;
  localparam int unsigned KEY_DEPTH = 4;
  localparam int unsigned AUTO_DEPTH = 16;
  localparam int unsigned BCONV_DEPTH = 32;
  localparam int unsigned LINK_DEPTH = 4;  // c sends per pass

  rp_uop_hdr_t                ct_hdr;
  rp_uop_hdr_t                key_hdr;
  rp_uop_hdr_t                prng_hdr;
  rp_uop_hdr_t                auto_hdr;
  logic        [STREAM_W-1:0] key_body;
  logic        [STREAM_W-1:0] prng_body;
  logic        [  AUTO_W-1:0] auto_body;
  rp_uop_hdr_t                lane_hdr;
  rp_uop_hdr_t                walk_hdr;
  rp_uop_hdr_t                csr_hdr;
  logic        [   DMA_W-1:0] ct_body;
  logic        [  LANE_W-1:0] lane_body;
  logic        [  WALK_W-1:0] walk_body;
  logic        [   CSR_W-1:0] csr_body;
  rp_uop_hdr_t                bconv_hdr;
  logic        [ BCONV_W-1:0] bconv_body;
  rp_uop_hdr_t                link_hdr;
  logic        [  LINK_W-1:0] link_body;
  logic                       link_queue_ready;

  assign push_ready_o[UNIT_NONE]    = 1'b0;
  assign push_ready_o[UNIT_LINK_RX] = 1'b0;

  // ---------------------------------------------------------------------------
  // Ciphertext DMA, key stream, generator and automorphism
  // ---------------------------------------------------------------------------

  rp_cmd_queue #(
      .DEPTH (ROW_DEPTH),
      .BODY_W(DMA_W)
  ) u_queue_ct (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (row_fire_i),
      .push_hdr_i  (row_uop_i.hdr),
      .push_body_i (row_uop_i[DMA_W-1:0]),
      .push_ready_o(push_ready_o[UNIT_DMA_CT]),
      .poisoned_i  (poisoned_i),
      .done_count_i(done_count_i),
      .uop_valid_o (ct_uop_valid_o),
      .uop_hdr_o   (ct_hdr),
      .uop_body_o  (ct_body),
      .uop_ready_i (ct_uop_ready_i)
  );

  rp_cmd_queue #(
      .DEPTH (KEY_DEPTH),
      .BODY_W(STREAM_W)
  ) u_queue_key (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i[UNIT_DMA_KEY]),
      .push_hdr_i  (push_hdr_i),
      .push_body_i (push_stream_i),
      .push_ready_o(push_ready_o[UNIT_DMA_KEY]),
      .poisoned_i  (poisoned_i),
      .done_count_i(done_count_i),
      .uop_valid_o (key_uop_valid_o),
      .uop_hdr_o   (key_hdr),
      .uop_body_o  (key_body),
      .uop_ready_i (key_uop_ready_i)
  );

  rp_cmd_queue #(
      .DEPTH (KEY_DEPTH),
      .BODY_W(STREAM_W)
  ) u_queue_prng (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i[UNIT_PRNG]),
      .push_hdr_i  (push_hdr_i),
      .push_body_i (push_stream_i),
      .push_ready_o(push_ready_o[UNIT_PRNG]),
      .poisoned_i  (poisoned_i),
      .done_count_i(done_count_i),
      .uop_valid_o (prng_uop_valid_o),
      .uop_hdr_o   (prng_hdr),
      .uop_body_o  (prng_body),
      .uop_ready_i (prng_uop_ready_i)
  );

  rp_cmd_queue #(
      .DEPTH (AUTO_DEPTH),
      .BODY_W(AUTO_W)
  ) u_queue_auto (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i[UNIT_AUTO]),
      .push_hdr_i  (push_hdr_i),
      .push_body_i (push_auto_i),
      .push_ready_o(push_ready_o[UNIT_AUTO]),
      .poisoned_i  (poisoned_i),
      .done_count_i(done_count_i),
      .uop_valid_o (auto_uop_valid_o),
      .uop_hdr_o   (auto_hdr),
      .uop_body_o  (auto_body),
      .uop_ready_i (auto_uop_ready_i)
  );

  // ---------------------------------------------------------------------------
  // Lanes, tables and conversions
  // ---------------------------------------------------------------------------

  rp_cmd_queue #(
      .DEPTH (LANE_DEPTH),
      .BODY_W(LANE_W)
  ) u_queue_lane (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i[UNIT_LANE]),
      .push_hdr_i  (push_hdr_i),
      .push_body_i (push_lane_i),
      .push_ready_o(push_ready_o[UNIT_LANE]),
      .poisoned_i  (poisoned_i),
      .done_count_i(done_count_i),
      .uop_valid_o (lane_uop_valid_o),
      .uop_hdr_o   (lane_hdr),
      .uop_body_o  (lane_body),
      .uop_ready_i (lane_uop_ready_i)
  );

  // Walked lane work has a queue of its own, so that it reaches the lanes
  // while the next lane step of a program waits. It takes no table constant,
  // so the queue leaves out the lookup flag and the constant.
  rp_cmd_queue #(
      .DEPTH (WALK_DEPTH),
      .BODY_W(WALK_W)
  ) u_queue_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (lane_fire_i),
      .push_hdr_i  (lane_push_i.hdr),
      .push_body_i (lane_push_i[LANE_W-1:LANE_W-WALK_W]),
      .push_ready_o(walk_ready_o),
      .poisoned_i  (poisoned_i),
      .done_count_i(done_count_i),
      .uop_valid_o (walk_uop_valid_o),
      .uop_hdr_o   (walk_hdr),
      .uop_body_o  (walk_body),
      .uop_ready_i (walk_uop_ready_i)
  );

  rp_cmd_queue #(
      .DEPTH (RP_CONV_CTX),
      .BODY_W(CSR_W)
  ) u_queue_csr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i[UNIT_CSR]),
      .push_hdr_i  (push_hdr_i),
      .push_body_i (push_csr_i),
      .push_ready_o(push_ready_o[UNIT_CSR]),
      .poisoned_i  (poisoned_i),
      .done_count_i(done_count_i),
      .uop_valid_o (csr_uop_valid_o),
      .uop_hdr_o   (csr_hdr),
      .uop_body_o  (csr_body),
      .uop_ready_i (csr_uop_ready_i)
  );

  rp_cmd_queue #(
      .DEPTH (BCONV_DEPTH),
      .BODY_W(BCONV_W)
  ) u_queue_bconv (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i[UNIT_BCONV]),
      .push_hdr_i  (push_hdr_i),
      .push_body_i (push_bconv_i),
      .push_ready_o(push_ready_o[UNIT_BCONV]),
      .poisoned_i  (poisoned_i),
      .done_count_i(done_count_i),
      .uop_valid_o (bconv_uop_valid_o),
      .uop_hdr_o   (bconv_hdr),
      .uop_body_o  (bconv_body),
      .uop_ready_i (bconv_uop_ready_i)
  );

  // ---------------------------------------------------------------------------
  // Link sends
  // ---------------------------------------------------------------------------

  // A send enters its queue only once every open before it has been taken,
  // so rp_link knows its context.
  assign push_ready_o[UNIT_LINK_TX] = link_queue_ready && open_free_i;

  rp_cmd_queue #(
      .DEPTH (LINK_DEPTH),
      .BODY_W(LINK_W)
  ) u_queue_link (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i[UNIT_LINK_TX]),
      .push_hdr_i  (push_hdr_i),
      .push_body_i (push_link_i),
      .push_ready_o(link_queue_ready),
      .poisoned_i  (poisoned_i),
      .done_count_i(done_count_i),
      .uop_valid_o (link_uop_valid_o),
      .uop_hdr_o   (link_hdr),
      .uop_body_o  (link_body),
      .uop_ready_i (link_uop_ready_i)
  );

  assign ct_uop_o    = rp_dma_uop_t'({ct_hdr, ct_body});
  assign key_uop_o   = rp_stream_uop_t'({key_hdr, key_body});
  assign prng_uop_o  = rp_stream_uop_t'({prng_hdr, prng_body});
  assign auto_uop_o  = rp_auto_uop_t'({auto_hdr, auto_body});
  assign lane_uop_o  = rp_lane_uop_t'({lane_hdr, lane_body});
  assign walk_uop_o  = rp_lane_uop_t'({walk_hdr, walk_body, (LANE_W - WALK_W)'(0)});
  assign csr_uop_o   = rp_csr_uop_t'({csr_hdr, csr_body});
  assign bconv_uop_o = rp_bconv_uop_t'({bconv_hdr, bconv_body});
  assign link_uop_o  = rp_link_uop_t'({link_hdr, link_body});

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  walk_without_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_uop_valid_o |-> (walk_hdr.wait_unit == UNIT_NONE));
  walk_without_constant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_fire_i |-> (!lane_push_i.lookup && lane_push_i.constant == '0));
  no_push_to_receive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push_i[UNIT_LINK_RX]);
  walked_rows_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push_i[UNIT_DMA_CT] && !push_i[UNIT_NONE]);
  sends_after_opens :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i[UNIT_LINK_TX] |-> open_free_i);
`endif

endmodule

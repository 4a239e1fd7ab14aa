// =============================================================================
// rp_cmd_syn.sv : command unit of one build for synthesis
// =============================================================================

module rp_cmd_syn #(
    parameter  int unsigned     CFG_SEL = 0,
    localparam rp_pkg::rp_cfg_t CFG     = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                          (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                          (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                           rp_pkg::RP_CFG_W32_LAYOUT
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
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
    output logic                   [   rp_pkg::RP_CTX-1:0] ctx_abort_o,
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
    input  logic                                          dma_idle_i
);

  rp_cmd #(
      .CFG(CFG)
  ) u_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ring_i           (ring_i),
      .status_o         (status_o),
      .set_info_i       (set_info_i),
      .cycle_i          (cycle_i),
      .desc_rd_req_o    (desc_rd_req_o),
      .desc_rd_rsp_i    (desc_rd_rsp_i),
      .cpl_wr_req_o     (cpl_wr_req_o),
      .cpl_wr_rsp_i     (cpl_wr_rsp_i),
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
      .rec_rd_req_o     (rec_rd_req_o),
      .rec_rd_rsp_i     (rec_rd_rsp_i),
      .ctx_abort_o      (ctx_abort_o),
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
      .done_i           (done_i),
      .err_i            (err_i),
      .dma_idle_i       (dma_idle_i)
  );

endmodule

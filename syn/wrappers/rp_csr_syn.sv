// =============================================================================
// rp_csr_syn.sv : register unit of one build for synthesis
// =============================================================================

module rp_csr_syn #(
    parameter  int unsigned     CFG_SEL = 0,
    localparam rp_pkg::rp_cfg_t CFG     = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                          (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                          (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                           rp_pkg::RP_CFG_W32_LAYOUT
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  rp_pkg::rp_axil_req_t                  csr_req_i,
    output rp_pkg::rp_axil_rsp_t                  csr_rsp_o,
    output logic                                  irq_o,
    output rp_pkg::rp_ring_cfg_t                  ring_o,
    input  rp_pkg::rp_cmd_status_t                cmd_status_i,
    output rp_pkg::rp_set_info_t   [CFG.sets-1:0] set_info_o,
    input  logic                                  uop_valid_i,
    input  rp_pkg::rp_csr_uop_t                   uop_i,
    output logic                                  uop_ready_o,
    output rp_pkg::rp_done_t                      done_o,
    output rp_pkg::rp_err_t                       err_o,
    output rp_pkg::rp_mrd_req_t                   tbl_rd_req_o,
    input  rp_pkg::rp_mrd_rsp_t                   tbl_rd_rsp_i,
    output rp_pkg::rp_const_wr_t                  const_wr_o,
    output rp_pkg::rp_ecc_inject_t                ecc_inject_o,
    input  logic                                  ecc_inject_done_i,
    input  rp_pkg::rp_perf_t                      perf_i,
    output logic                   [        63:0] cycle_o,
    output rp_pkg::rp_link_cfg_t                  link_cfg_o,
    input  rp_pkg::rp_link_status_t               link_status_i,
    input  logic                   [        15:0] seq_next_i
);

  rp_csr #(
      .CFG       (CFG),
      .axil_req_t(rp_pkg::rp_axil_req_t),
      .axil_rsp_t(rp_pkg::rp_axil_rsp_t)
  ) u_csr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .csr_req_i        (csr_req_i),
      .csr_rsp_o        (csr_rsp_o),
      .irq_o            (irq_o),
      .ring_o           (ring_o),
      .cmd_status_i     (cmd_status_i),
      .set_info_o       (set_info_o),
      .uop_valid_i      (uop_valid_i),
      .uop_i            (uop_i),
      .uop_ready_o      (uop_ready_o),
      .done_o           (done_o),
      .err_o            (err_o),
      .tbl_rd_req_o     (tbl_rd_req_o),
      .tbl_rd_rsp_i     (tbl_rd_rsp_i),
      .const_wr_o       (const_wr_o),
      .ecc_inject_o     (ecc_inject_o),
      .ecc_inject_done_i(ecc_inject_done_i),
      .perf_i           (perf_i),
      .cycle_o          (cycle_o),
      .link_cfg_o       (link_cfg_o),
      .link_status_i    (link_status_i),
      .seq_next_i       (seq_next_i)
  );

endmodule

// =============================================================================
// rp_dma.sv : ct and key DMA ports with client routing
// =============================================================================

module rp_dma #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    parameter type axi_req_t = rp_pkg::rp_axi_req_t,
    parameter type axi_rsp_t = rp_pkg::rp_axi_rsp_t,
    parameter type spad_req_t = logic,
    parameter type spad_rsp_t = logic
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    output axi_req_t            ct_req_o,
    input  axi_rsp_t            ct_rsp_i,
    output axi_req_t            key_req_o,
    input  axi_rsp_t            key_rsp_i,
    input  logic                ct_uop_valid_i,
    input  rp_pkg::rp_dma_uop_t ct_uop_i,
    output logic                ct_uop_ready_o,
    output rp_pkg::rp_done_t    ct_done_o,
    output rp_pkg::rp_err_t     ct_err_o,
    input  logic                key_uop_valid_i,
    input  rp_pkg::rp_dma_uop_t key_uop_i,
    output logic                key_uop_ready_o,
    output rp_pkg::rp_done_t    key_done_o,
    output rp_pkg::rp_err_t     key_err_o,
    output spad_req_t           ct_spad_req_o,
    input  spad_rsp_t           ct_spad_rsp_i,
    output spad_req_t           key_spad_req_o,
    input  spad_rsp_t           key_spad_rsp_i,
    input  rp_pkg::rp_mrd_req_t desc_rd_req_i,
    output rp_pkg::rp_mrd_rsp_t desc_rd_rsp_o,
    input  rp_pkg::rp_mwr_req_t cpl_wr_req_i,
    output rp_pkg::rp_mwr_rsp_t cpl_wr_rsp_o,
    input  rp_pkg::rp_mrd_req_t tbl_rd_req_i,
    output rp_pkg::rp_mrd_rsp_t tbl_rd_rsp_o,
    output logic                ct_busy_o,
    output logic                key_busy_o,
    output logic                idle_o
);

  logic ct_idle;
  logic key_idle;

  // ---------------------------------------------------------------------------
  // ct port: limbs, descriptors and completion records
  // ---------------------------------------------------------------------------

  rp_dma_port #(
      .CFG       (CFG),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .spad_req_t(spad_req_t),
      .spad_rsp_t(spad_rsp_t),
      .CLIENT_ID (rp_dma_pkg::DMA_ID_CMD)
  ) u_ct (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .axi_req_o  (ct_req_o),
      .axi_rsp_i  (ct_rsp_i),
      .uop_valid_i(ct_uop_valid_i),
      .uop_i      (ct_uop_i),
      .uop_ready_o(ct_uop_ready_o),
      .done_o     (ct_done_o),
      .err_o      (ct_err_o),
      .spad_req_o (ct_spad_req_o),
      .spad_rsp_i (ct_spad_rsp_i),
      .rd_req_i   (desc_rd_req_i),
      .rd_rsp_o   (desc_rd_rsp_o),
      .wr_req_i   (cpl_wr_req_i),
      .wr_rsp_o   (cpl_wr_rsp_o),
      .busy_o     (ct_busy_o),
      .idle_o     (ct_idle)
  );

  // ---------------------------------------------------------------------------
  // key port: key streams and parameter-set tables
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  // the key port takes no client writes
  rp_pkg::rp_mwr_rsp_t key_wr_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  rp_dma_port #(
      .CFG       (CFG),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .spad_req_t(spad_req_t),
      .spad_rsp_t(spad_rsp_t),
      .CLIENT_ID (rp_dma_pkg::DMA_ID_TBL)
  ) u_key (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .axi_req_o  (key_req_o),
      .axi_rsp_i  (key_rsp_i),
      .uop_valid_i(key_uop_valid_i),
      .uop_i      (key_uop_i),
      .uop_ready_o(key_uop_ready_o),
      .done_o     (key_done_o),
      .err_o      (key_err_o),
      .spad_req_o (key_spad_req_o),
      .spad_rsp_i (key_spad_rsp_i),
      .rd_req_i   (tbl_rd_req_i),
      .rd_rsp_o   (tbl_rd_rsp_o),
      .wr_req_i   ('0),
      .wr_rsp_o   (key_wr_rsp),
      .busy_o     (key_busy_o),
      .idle_o     (key_idle)
  );

  assign idle_o = ct_idle && key_idle;

endmodule

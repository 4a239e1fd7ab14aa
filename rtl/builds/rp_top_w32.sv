// =============================================================================
// rp_top_w32.sv : shipped build with the W32_FULL configuration
// =============================================================================

module rp_top_w32 (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  rp_pkg::rp_axil_req_t  csr_req_i,
  output rp_pkg::rp_axil_rsp_t  csr_rsp_o,
  output rp_pkg::rp_axi_req_t   ct_req_o,
  input  rp_pkg::rp_axi_rsp_t   ct_rsp_i,
  output rp_pkg::rp_axi_req_t   key_req_o,
  input  rp_pkg::rp_axi_rsp_t   key_rsp_i,
  output logic                  irq_o,
  input  rp_pkg::rp_link_flit_t link_rx_i,
  output logic                  link_rx_credit_o,
  output rp_pkg::rp_link_flit_t link_tx_o,
  input  logic                  link_tx_credit_i
);

  rp_top #(
    .CFG             (rp_pkg::RP_CFG_W32_FULL),
    .axi_req_t       (rp_pkg::rp_axi_req_t),
    .axi_rsp_t       (rp_pkg::rp_axi_rsp_t),
    .axil_req_t      (rp_pkg::rp_axil_req_t),
    .axil_rsp_t      (rp_pkg::rp_axil_rsp_t),
    .link_flit_t     (rp_pkg::rp_link_flit_t)
  ) u_top (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .csr_req_i       (csr_req_i),
    .csr_rsp_o       (csr_rsp_o),
    .ct_req_o        (ct_req_o),
    .ct_rsp_i        (ct_rsp_i),
    .key_req_o       (key_req_o),
    .key_rsp_i       (key_rsp_i),
    .irq_o           (irq_o),
    .link_rx_i       (link_rx_i),
    .link_rx_credit_o(link_rx_credit_o),
    .link_tx_o       (link_tx_o),
    .link_tx_credit_i(link_tx_credit_i)
  );

endmodule

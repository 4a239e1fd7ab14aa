// =============================================================================
// rp_link_syn.sv : tile link unit with flat ports for synthesis
// =============================================================================

`include "rp_typedef.svh"

module rp_link_syn #(
    parameter int unsigned CFG_SEL = 0,
    localparam rp_pkg::rp_cfg_t CFG        = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                             (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                             (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                              rp_pkg::RP_CFG_W32_LAYOUT,
    localparam int unsigned SPAD_REQ_W = 2 + rp_pkg::RP_CTX_W + CFG.banks * (rp_pkg::rp_bank_aw(
        CFG
    ) + rp_pkg::RP_BANK_BITS),
    localparam int unsigned SPAD_RSP_W = 3 + rp_pkg::RP_CTX_W + CFG.banks * rp_pkg::RP_BANK_BITS
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  rp_pkg::rp_link_cfg_t                    cfg_i,
    output rp_pkg::rp_link_status_t                 status_o,
    input  rp_pkg::rp_link_flit_t                   rx_i,
    output logic                                    rx_credit_o,
    output rp_pkg::rp_link_flit_t                   tx_o,
    input  logic                                    tx_credit_i,
    input  rp_pkg::rp_link_open_t                   open_i,
    output logic                                    open_ready_o,
    input  logic                 [rp_pkg::RP_CTX-1:0] abort_i,
    input  logic                                    uop_valid_i,
    input  rp_pkg::rp_link_uop_t                    uop_i,
    output logic                                    uop_ready_o,
    output rp_pkg::rp_done_t                        tx_done_o,
    output rp_pkg::rp_err_t                         tx_err_o,
    output rp_pkg::rp_done_t                        rx_done_o,
    output rp_pkg::rp_err_t                         rx_err_o,
    output logic                 [  SPAD_REQ_W-1:0] spad_req_o,
    input  logic                 [  SPAD_RSP_W-1:0] spad_rsp_i,
    output logic                                    busy_o
);

  `RP_SPAD_TYPEDEFS(CFG)

  spad_req_t spad_req;

  rp_link #(
      .CFG        (CFG),
      .link_flit_t(rp_pkg::rp_link_flit_t),
      .spad_req_t (spad_req_t),
      .spad_rsp_t (spad_rsp_t)
  ) u_link (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .status_o    (status_o),
      .rx_i        (rx_i),
      .rx_credit_o (rx_credit_o),
      .tx_o        (tx_o),
      .tx_credit_i (tx_credit_i),
      .open_i      (open_i),
      .open_ready_o(open_ready_o),
      .abort_i     (abort_i),
      .uop_valid_i (uop_valid_i),
      .uop_i       (uop_i),
      .uop_ready_o (uop_ready_o),
      .tx_done_o   (tx_done_o),
      .tx_err_o    (tx_err_o),
      .rx_done_o   (rx_done_o),
      .rx_err_o    (rx_err_o),
      .spad_req_o  (spad_req),
      .spad_rsp_i  (spad_rsp_t'(spad_rsp_i)),
      .busy_o      (busy_o)
  );

  assign spad_req_o = spad_req;

  if ($bits(spad_req_t) != SPAD_REQ_W) begin : g_width_check
    $error("rp_link_syn: port widths differ from the request types");
  end

endmodule

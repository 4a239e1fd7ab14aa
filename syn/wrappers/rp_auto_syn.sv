// =============================================================================
// rp_auto_syn.sv : automorphism unit with flat ports for synthesis
// =============================================================================

`include "rp_typedef.svh"

module rp_auto_syn #(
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
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  uop_valid_i,
    input  rp_pkg::rp_auto_uop_t                  uop_i,
    output logic                                  uop_ready_o,
    output rp_pkg::rp_done_t                      done_o,
    output rp_pkg::rp_err_t                       err_o,
    output logic                 [SPAD_REQ_W-1:0] spad_req_o,
    input  logic                 [SPAD_RSP_W-1:0] spad_rsp_i,
    output logic                                  busy_o
);

  `RP_SPAD_TYPEDEFS(CFG)

  spad_req_t spad_req;

  rp_auto #(
      .CFG       (CFG),
      .spad_req_t(spad_req_t),
      .spad_rsp_t(spad_rsp_t)
  ) u_auto (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .uop_valid_i(uop_valid_i),
      .uop_i      (uop_i),
      .uop_ready_o(uop_ready_o),
      .done_o     (done_o),
      .err_o      (err_o),
      .spad_req_o (spad_req),
      .spad_rsp_i (spad_rsp_t'(spad_rsp_i)),
      .busy_o     (busy_o)
  );

  assign spad_req_o = spad_req;

  if ($bits(spad_req_t) != SPAD_REQ_W) begin : g_width_check
    $error("rp_auto_syn: port widths differ from the request types");
  end

endmodule

// =============================================================================
// rp_bconv_syn.sv : basis conversion array with flat ports for synthesis
// =============================================================================

`include "rp_typedef.svh"

module rp_bconv_syn #(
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
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               pass_valid_i,
    input  rp_bconv_pkg::rp_bconv_pass_t                       pass_i,
    output logic                                               pass_ready_o,
    output rp_bconv_pkg::rp_bconv_const_req_t                  src_const_req_o,
    input  rp_bconv_pkg::rp_bconv_src_const_t                  src_const_i,
    output rp_bconv_pkg::rp_bconv_const_req_t                  dst_const_req_o,
    input  rp_bconv_pkg::rp_bconv_dst_const_t                  dst_const_i,
    output rp_bconv_pkg::rp_bconv_const_req_t                  mac_const_req_o,
    input  logic                              [          63:0] mac_const_i,
    output logic                              [SPAD_REQ_W-1:0] spad_req_o,
    input  logic                              [SPAD_RSP_W-1:0] spad_rsp_i,
    output rp_pkg::rp_done_t                                   done_o,
    output rp_pkg::rp_err_t                                    err_o,
    output logic                                               busy_o
);

  `RP_SPAD_TYPEDEFS(CFG)

  spad_req_t spad_req;

  rp_bconv #(
      .CFG       (CFG),
      .spad_req_t(spad_req_t),
      .spad_rsp_t(spad_rsp_t)
  ) u_bconv (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pass_valid_i   (pass_valid_i),
      .pass_i         (pass_i),
      .pass_ready_o   (pass_ready_o),
      .src_const_req_o(src_const_req_o),
      .src_const_i    (src_const_i),
      .dst_const_req_o(dst_const_req_o),
      .dst_const_i    (dst_const_i),
      .mac_const_req_o(mac_const_req_o),
      .mac_const_i    (mac_const_i),
      .spad_req_o     (spad_req),
      .spad_rsp_i     (spad_rsp_t'(spad_rsp_i)),
      .done_o         (done_o),
      .err_o          (err_o),
      .busy_o         (busy_o)
  );

  assign spad_req_o = spad_req;

  if ($bits(spad_req_t) != SPAD_REQ_W || $bits(spad_rsp_t) != SPAD_RSP_W) begin : g_width_check
    $error("rp_bconv_syn: port widths differ from the request types");
  end

endmodule

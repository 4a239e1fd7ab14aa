// =============================================================================
// lint_bconv.sv : basis conversion array on one configuration, for lint
// =============================================================================

`include "rp_typedef.svh"

module lint_bconv #(
    parameter int unsigned CFG_SEL = 0,
    localparam rp_pkg::rp_cfg_t CFG = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                      (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                      (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                       rp_pkg::RP_CFG_W32_LAYOUT
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     pass_valid_i,
    input  rp_bconv_pkg::rp_bconv_pass_t             pass_i,
    output logic                                     pass_ready_o,
    output rp_bconv_pkg::rp_bconv_const_req_t        src_const_req_o,
    input  rp_bconv_pkg::rp_bconv_src_const_t        src_const_i,
    output rp_bconv_pkg::rp_bconv_const_req_t        dst_const_req_o,
    input  rp_bconv_pkg::rp_bconv_dst_const_t        dst_const_i,
    output rp_bconv_pkg::rp_bconv_const_req_t        mac_const_req_o,
    input  logic                              [63:0] mac_const_i,
    output logic                                     spad_valid_o,
    output logic                                     spad_write_o,
    output logic                                     spad_parity_o,
    input  logic                                     spad_gnt_i,
    input  logic                                     spad_rvalid_i,
    input  logic                              [63:0] spad_rdata_i,
    input  logic                                     spad_err_i,
    output rp_pkg::rp_done_t                         done_o,
    output rp_pkg::rp_err_t                          err_o,
    output logic                                     busy_o
);

  `RP_SPAD_TYPEDEFS(CFG)

  spad_req_t spad_req;
  spad_rsp_t spad_rsp;

  // every bank sees a copy of the same data word, and the request folds into one parity bit
  always_comb begin
    spad_rsp            = '0;
    spad_rsp.gnt        = spad_gnt_i;
    spad_rsp.rvalid     = spad_rvalid_i;
    spad_rsp.err_double = spad_err_i;
    for (int unsigned bank = 0; bank < CFG.banks; bank++) begin
      spad_rsp.rdata[bank] = {2{spad_rdata_i ^ 64'(bank)}};
    end
  end

  assign spad_valid_o  = spad_req.valid;
  assign spad_write_o  = spad_req.write;
  assign spad_parity_o = ^{spad_req.ctx, spad_req.addr, spad_req.wdata};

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
      .spad_rsp_i     (spad_rsp),
      .done_o         (done_o),
      .err_o          (err_o),
      .busy_o         (busy_o)
  );

endmodule

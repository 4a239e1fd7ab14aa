// =============================================================================
// rp_ntt_syn.sv : transform engine with flat ports for synthesis
// =============================================================================

`include "rp_typedef.svh"

module rp_ntt_syn #(
    parameter int unsigned CFG_SEL = 0,
    localparam rp_pkg::rp_cfg_t CFG        = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                             (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                             (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                              rp_pkg::RP_CFG_W32_LAYOUT,
    localparam int unsigned SPAD_REQ_W = 2 + rp_pkg::RP_CTX_W + CFG.banks * (rp_pkg::rp_bank_aw(
        CFG
    ) + rp_pkg::RP_BANK_BITS),
    localparam int unsigned SPAD_RSP_W = 3 + rp_pkg::RP_CTX_W + CFG.banks * rp_pkg::RP_BANK_BITS,
    localparam int unsigned LANE_REQ_W = 1 + $bits(
        rp_pkg::rp_lane_op_e
    ) + rp_pkg::RP_SET_W + rp_pkg::RP_PRIME_W + 16 + 4 * CFG.lanes * CFG.word_bits,
    localparam int unsigned LANE_RSP_W = 1 + 16 + 2 * CFG.lanes * CFG.word_bits
) (
    input  logic                                  clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable conditions sample the reset too
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rp_pkg::rp_const_wr_t                  const_wr_i,
    input  logic                                  uop_valid_i,
    input  rp_pkg::rp_lane_uop_t                  uop_i,
    output logic                                  uop_ready_o,
    output rp_pkg::rp_done_t                      done_o,
    output rp_pkg::rp_err_t                       err_o,
    output logic                 [SPAD_REQ_W-1:0] spad_req_o,
    input  logic                 [SPAD_RSP_W-1:0] spad_rsp_i,
    output logic                 [LANE_REQ_W-1:0] lane_req_o,
    input  logic                 [LANE_RSP_W-1:0] lane_rsp_i,
    output logic                                  busy_o,
    output logic                                  bfly_o
);

  `RP_SPAD_TYPEDEFS(CFG)
  `RP_LANE_TYPEDEFS(CFG)

  spad_req_t spad_req;
  lane_req_t lane_req;

  rp_ntt #(
      .CFG       (CFG),
      .spad_req_t(spad_req_t),
      .spad_rsp_t(spad_rsp_t),
      .lane_req_t(lane_req_t),
      .lane_rsp_t(lane_rsp_t)
  ) u_ntt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .const_wr_i (const_wr_i),
      .uop_valid_i(uop_valid_i),
      .uop_i      (uop_i),
      .uop_ready_o(uop_ready_o),
      .done_o     (done_o),
      .err_o      (err_o),
      .spad_req_o (spad_req),
      .spad_rsp_i (spad_rsp_t'(spad_rsp_i)),
      .lane_req_o (lane_req),
      .lane_rsp_i (lane_rsp_t'(lane_rsp_i)),
      .busy_o     (busy_o),
      .bfly_o     (bfly_o)
  );

  assign spad_req_o = spad_req;
  assign lane_req_o = lane_req;

  if ($bits(spad_req_t) != SPAD_REQ_W || $bits(lane_req_t) != LANE_REQ_W) begin : g_width_check
    $error("rp_ntt_syn: port widths differ from the request types");
  end

endmodule

// =============================================================================
// rp_spad_syn.sv : scratchpad with flat ports for standalone synthesis
// =============================================================================

`include "rp_typedef.svh"

module rp_spad_syn #(
    parameter int unsigned CFG_SEL = 2,
    localparam rp_pkg::rp_cfg_t CFG     = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                        (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                        (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                         rp_pkg::RP_CFG_W32_LAYOUT,
    localparam int unsigned PORTS = rp_pkg::RP_SPAD_PORTS,
    localparam int unsigned REQ_W = 2 + rp_pkg::RP_CTX_W + CFG.banks * (rp_pkg::rp_bank_aw(
        CFG
    ) + rp_pkg::RP_BANK_BITS),
    localparam int unsigned RSP_W = 3 + rp_pkg::RP_CTX_W + CFG.banks * rp_pkg::RP_BANK_BITS
) (
    input  logic                                          clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // assertion disable conditions count as a synchronous use of the reset
    input  logic                                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                   [PORTS-1:0][REQ_W-1:0] req_i,
    output logic                   [PORTS-1:0][RSP_W-1:0] rsp_o,
    input  rp_pkg::rp_ecc_inject_t                        inject_i,
    output logic                                          inject_done_o,
    output logic                                          ecc_corr_o,
    output logic                                          ecc_uncorr_o
);

  `RP_SPAD_TYPEDEFS(CFG)

  spad_req_t [PORTS-1:0] req;
  spad_rsp_t [PORTS-1:0] rsp;

  assign req   = req_i;
  assign rsp_o = rsp;

  rp_spad #(
      .CFG       (CFG),
      .spad_req_t(spad_req_t),
      .spad_rsp_t(spad_rsp_t)
  ) u_spad (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req),
      .rsp_o        (rsp),
      .inject_i     (inject_i),
      .inject_done_o(inject_done_o),
      .ecc_corr_o   (ecc_corr_o),
      .ecc_uncorr_o (ecc_uncorr_o)
  );

endmodule

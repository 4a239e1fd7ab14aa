// =============================================================================
// rp_dma_port_syn.sv : rp_dma_port with scratchpad types, for synthesis
// =============================================================================

`include "rp_typedef.svh"

module rp_dma_port_syn #(
  parameter  int unsigned     CFG_SEL = 2,
  localparam rp_pkg::rp_cfg_t CFG   = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL
                                    : (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL
                                    : (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT
                                    :                  rp_pkg::RP_CFG_W32_LAYOUT,
  localparam int unsigned     REQ_W = 2 + rp_pkg::RP_CTX_W
                                      + CFG.banks * (rp_pkg::rp_bank_aw(CFG) + rp_pkg::RP_BANK_BITS),
  localparam int unsigned     RSP_W = 3 + rp_pkg::RP_CTX_W + CFG.banks * rp_pkg::RP_BANK_BITS
) (
  input  logic                clk_i,
  // assertions sample the reset on the clock as well
  /* verilator lint_off SYNCASYNCNET */
  input  logic                rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  output rp_pkg::rp_axi_req_t axi_req_o,
  input  rp_pkg::rp_axi_rsp_t axi_rsp_i,
  input  logic                uop_valid_i,
  input  rp_pkg::rp_dma_uop_t uop_i,
  output logic                uop_ready_o,
  output rp_pkg::rp_done_t    done_o,
  output rp_pkg::rp_err_t     err_o,
  output logic [REQ_W-1:0]    spad_req_o,
  input  logic [RSP_W-1:0]    spad_rsp_i,
  input  rp_pkg::rp_mrd_req_t rd_req_i,
  output rp_pkg::rp_mrd_rsp_t rd_rsp_o,
  input  rp_pkg::rp_mwr_req_t wr_req_i,
  output rp_pkg::rp_mwr_rsp_t wr_rsp_o,
  input  logic [rp_pkg::RP_CTX-1:0] abort_i,
  input  rp_pkg::rp_mrd_req_t reader_req_i,
  output rp_pkg::rp_mrd_rsp_t reader_rsp_o,
  output logic                busy_o,
  output logic                idle_o
);

  `RP_SPAD_TYPEDEFS(CFG)

  spad_req_t spad_req;

  rp_dma_port #(
    .CFG       (CFG),
    .spad_req_t(spad_req_t),
    .spad_rsp_t(spad_rsp_t)
  ) u_port (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .axi_req_o  (axi_req_o),
    .axi_rsp_i  (axi_rsp_i),
    .uop_valid_i(uop_valid_i),
    .uop_i      (uop_i),
    .uop_ready_o(uop_ready_o),
    .done_o     (done_o),
    .err_o      (err_o),
    .spad_req_o (spad_req),
    .spad_rsp_i (spad_rsp_t'(spad_rsp_i)),
    .rd_req_i   (rd_req_i),
    .rd_rsp_o   (rd_rsp_o),
    .wr_req_i   (wr_req_i),
    .wr_rsp_o   (wr_rsp_o),
    .abort_i    (abort_i),
    .reader_req_i(reader_req_i),
    .reader_rsp_o(reader_rsp_o),
    .busy_o     (busy_o),
    .idle_o     (idle_o)
  );

  assign spad_req_o = spad_req;

endmodule

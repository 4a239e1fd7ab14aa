// =============================================================================
// rp_dma_syn.sv : rp_dma with scratchpad types, for lint and synthesis
// =============================================================================

`include "rp_typedef.svh"

module rp_dma_syn #(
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
  output rp_pkg::rp_axi_req_t ct_req_o,
  input  rp_pkg::rp_axi_rsp_t ct_rsp_i,
  output rp_pkg::rp_axi_req_t key_req_o,
  input  rp_pkg::rp_axi_rsp_t key_rsp_i,
  input  logic                ct_uop_valid_i,
  input  rp_pkg::rp_dma_uop_t ct_uop_i,
  output logic                ct_uop_ready_o,
  output rp_pkg::rp_done_t    ct_done_o,
  output rp_pkg::rp_err_t     ct_err_o,
  input  logic                key_uop_valid_i,
  input  rp_pkg::rp_stream_uop_t key_uop_i,
  output logic                key_uop_ready_o,
  output rp_pkg::rp_done_t    key_done_o,
  output rp_pkg::rp_err_t     key_err_o,
  input  rp_pkg::rp_credit_t  credit_i,
  input  logic [rp_pkg::RP_CTX-1:0] abort_i,
  output logic [REQ_W-1:0]    ct_spad_req_o,
  input  logic [RSP_W-1:0]    ct_spad_rsp_i,
  output logic [REQ_W-1:0]    key_spad_req_o,
  input  logic [RSP_W-1:0]    key_spad_rsp_i,
  input  rp_pkg::rp_mrd_req_t desc_rd_req_i,
  output rp_pkg::rp_mrd_rsp_t desc_rd_rsp_o,
  input  rp_pkg::rp_mwr_req_t cpl_wr_req_i,
  output rp_pkg::rp_mwr_rsp_t cpl_wr_rsp_o,
  input  rp_pkg::rp_mrd_req_t tbl_rd_req_i,
  output rp_pkg::rp_mrd_rsp_t tbl_rd_rsp_o,
  input  rp_pkg::rp_mrd_req_t rec_rd_req_i,
  output rp_pkg::rp_mrd_rsp_t rec_rd_rsp_o,
  output logic                ct_busy_o,
  output logic                key_busy_o,
  output logic                idle_o
);

  `RP_SPAD_TYPEDEFS(CFG)

  spad_req_t ct_spad_req;
  spad_req_t key_spad_req;

  rp_dma #(
    .CFG       (CFG),
    .spad_req_t(spad_req_t),
    .spad_rsp_t(spad_rsp_t)
  ) u_dma (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ct_req_o       (ct_req_o),
    .ct_rsp_i       (ct_rsp_i),
    .key_req_o      (key_req_o),
    .key_rsp_i      (key_rsp_i),
    .ct_uop_valid_i (ct_uop_valid_i),
    .ct_uop_i       (ct_uop_i),
    .ct_uop_ready_o (ct_uop_ready_o),
    .ct_done_o      (ct_done_o),
    .ct_err_o       (ct_err_o),
    .key_uop_valid_i(key_uop_valid_i),
    .key_uop_i      (key_uop_i),
    .key_uop_ready_o(key_uop_ready_o),
    .key_done_o     (key_done_o),
    .key_err_o      (key_err_o),
    .credit_i       (credit_i),
    .abort_i        (abort_i),
    .ct_spad_req_o  (ct_spad_req),
    .ct_spad_rsp_i  (spad_rsp_t'(ct_spad_rsp_i)),
    .key_spad_req_o (key_spad_req),
    .key_spad_rsp_i (spad_rsp_t'(key_spad_rsp_i)),
    .desc_rd_req_i  (desc_rd_req_i),
    .desc_rd_rsp_o  (desc_rd_rsp_o),
    .cpl_wr_req_i   (cpl_wr_req_i),
    .cpl_wr_rsp_o   (cpl_wr_rsp_o),
    .tbl_rd_req_i   (tbl_rd_req_i),
    .tbl_rd_rsp_o   (tbl_rd_rsp_o),
    .rec_rd_req_i   (rec_rd_req_i),
    .rec_rd_rsp_o   (rec_rd_rsp_o),
    .ct_busy_o      (ct_busy_o),
    .key_busy_o     (key_busy_o),
    .idle_o         (idle_o)
  );

  assign ct_spad_req_o  = ct_spad_req;
  assign key_spad_req_o = key_spad_req;

endmodule

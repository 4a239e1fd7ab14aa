// =============================================================================
// rp_bconv_ctrl_syn.sv : conversion array control without columns, for layout
// =============================================================================

`include "rp_typedef.svh"

// Every control word stage goes out through a port, including stages that no
// column reads. The run therefore keeps a few registers that synthesis of the
// whole array would remove.
module rp_bconv_ctrl_syn #(
    parameter int unsigned CFG_SEL = 2,
    localparam rp_pkg::rp_cfg_t CFG        = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                             (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                             (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                              rp_pkg::RP_CFG_W32_LAYOUT,
    localparam int unsigned SPAD_REQ_W = 2 + rp_pkg::RP_CTX_W + CFG.banks * (rp_pkg::rp_bank_aw(
        CFG
    ) + rp_pkg::RP_BANK_BITS),
    localparam int unsigned SPAD_RSP_W = 3 + rp_pkg::RP_CTX_W + CFG.banks * rp_pkg::RP_BANK_BITS,
    localparam int unsigned WIDTH = CFG.word_bits,
    localparam int unsigned HALF = CFG.lanes * WIDTH,
    localparam int unsigned ROW_W = CFG.banks * rp_pkg::RP_BANK_BITS,
    localparam int unsigned F_LAST = rp_bconv_ctl_pkg::f_v_write(WIDTH),
    localparam int unsigned S_LAST = rp_bconv_ctl_pkg::s_out(WIDTH)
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
    output logic                                               busy_o,
    output rp_bconv_ctl_pkg::rp_bconv_front_t [      F_LAST:0] front_o,
    output rp_bconv_ctl_pkg::rp_bconv_back_t  [      S_LAST:0] back_o,
    output logic                              [     ROW_W-1:0] row_data_o,
    input  logic                              [      HALF-1:0] y_wdata_i,
    output logic                              [      HALF-1:0] y_rdata_o,
    output logic                              [      HALF-1:0] key_rdata_o,
    output logic                              [     WIDTH-1:0] const_o,
    output logic                              [     WIDTH-1:0] const_neg_o,
    output logic                              [     WIDTH-1:0] const_side_o,
    output logic                              [     WIDTH-1:0] const_extra_o,
    input  logic                              [      HALF-1:0] results_i
);

  `RP_SPAD_TYPEDEFS(CFG)

  spad_req_t spad_req;

  rp_bconv_ctrl #(
      .CFG       (CFG),
      .spad_req_t(spad_req_t),
      .spad_rsp_t(spad_rsp_t)
  ) u_ctrl (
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
      .busy_o         (busy_o),
      .front_o        (front_o),
      .back_o         (back_o),
      .row_data_o     (row_data_o),
      .y_wdata_i      (y_wdata_i),
      .y_rdata_o      (y_rdata_o),
      .key_rdata_o    (key_rdata_o),
      .const_o        (const_o),
      .const_neg_o    (const_neg_o),
      .const_side_o   (const_side_o),
      .const_extra_o  (const_extra_o),
      .results_i      (results_i)
  );

  assign spad_req_o = spad_req;

  if ($bits(spad_req_t) != SPAD_REQ_W || $bits(spad_rsp_t) != SPAD_RSP_W) begin : g_width_check
    $error("rp_bconv_ctrl_syn: port widths differ from the request types");
  end

endmodule

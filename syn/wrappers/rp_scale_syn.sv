// =============================================================================
// rp_scale_syn.sv : conversion front end for synthesis by configuration
// =============================================================================

module rp_scale_syn #(
  parameter int unsigned CFG_SEL = 0
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  rp_pkg::rp_const_wr_t              const_wr_i,
  input  logic                              uop_valid_i,
  input  rp_pkg::rp_bconv_uop_t             uop_i,
  output logic                              uop_ready_o,
  output rp_pkg::rp_done_t                  done_o,
  output rp_pkg::rp_err_t                   err_o,
  output logic                              pass_valid_o,
  output rp_bconv_pkg::rp_bconv_pass_t      pass_o,
  input  logic                              pass_ready_i,
  input  rp_bconv_pkg::rp_bconv_const_req_t src_const_req_i,
  output rp_bconv_pkg::rp_bconv_src_const_t src_const_o,
  input  rp_bconv_pkg::rp_bconv_const_req_t dst_const_req_i,
  output rp_bconv_pkg::rp_bconv_dst_const_t dst_const_o,
  input  rp_bconv_pkg::rp_bconv_const_req_t mac_const_req_i,
  output logic [63:0]                       mac_const_o,
  input  rp_pkg::rp_done_t                  bconv_done_i,
  input  rp_pkg::rp_err_t                   bconv_err_i,
  input  logic                              lookup_valid_i,
  input  logic [rp_pkg::RP_SET_W-1:0]       lookup_set_i,
  input  logic [rp_pkg::RP_TBL_IDX_W-1:0]   lookup_index_i,
  output logic [63:0]                       lookup_data_o,
  output rp_pkg::rp_credit_t                credit_o
);

  localparam rp_pkg::rp_cfg_t CFG = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                    (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                    (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                     rp_pkg::RP_CFG_W32_LAYOUT;

  rp_scale #(
    .CFG(CFG)
  ) u_scale (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .const_wr_i     (const_wr_i),
    .uop_valid_i    (uop_valid_i),
    .uop_i          (uop_i),
    .uop_ready_o    (uop_ready_o),
    .done_o         (done_o),
    .err_o          (err_o),
    .pass_valid_o   (pass_valid_o),
    .pass_o         (pass_o),
    .pass_ready_i   (pass_ready_i),
    .src_const_req_i(src_const_req_i),
    .src_const_o    (src_const_o),
    .dst_const_req_i(dst_const_req_i),
    .dst_const_o    (dst_const_o),
    .mac_const_req_i(mac_const_req_i),
    .mac_const_o    (mac_const_o),
    .bconv_done_i   (bconv_done_i),
    .bconv_err_i    (bconv_err_i),
    .lookup_valid_i (lookup_valid_i),
    .lookup_set_i   (lookup_set_i),
    .lookup_index_i (lookup_index_i),
    .lookup_data_o  (lookup_data_o),
    .credit_o       (credit_o)
  );

endmodule

// =============================================================================
// tb_scale.sv : conversion front end testbench with flat ports
// =============================================================================

module tb_scale #(
  parameter int unsigned CFG_SEL = 2,
  localparam rp_pkg::rp_cfg_t CFG = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                    (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                    (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                     rp_pkg::RP_CFG_W32_LAYOUT
) (
  input  logic          clk_i,
  /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
  input  logic          rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // constant broadcast
  input  logic          wr_valid_i,
  input  logic          wr_conv_valid_i,
  input  logic [  2:0]  wr_set_i,
  input  logic [rp_pkg::RP_CTX_W-1:0]  wr_ctx_i,
  input  logic          wr_slot_i,
  input  logic [ 12:0]  wr_index_i,
  input  logic [ 63:0]  wr_data_i,
  // micro-operations
  input  logic          uop_valid_i,
  input  logic [  3:0]  uop_op_i,
  input  logic [rp_pkg::RP_CTX_W-1:0]  uop_ctx_i,
  input  logic          uop_skip_i,
  input  logic [  2:0]  uop_set_i,
  input  logic [  4:0]  uop_log_n_i,
  input  logic [  6:0]  uop_level_i,
  input  logic [  6:0]  uop_p_count_i,
  input  logic [  6:0]  uop_q_count_i,
  input  logic [  6:0]  uop_a_count_i,
  input  logic [  5:0]  uop_lift_e_i,
  input  logic [ 15:0]  uop_src_row_i,
  input  logic [ 15:0]  uop_aux_row_i,
  input  logic [ 15:0]  uop_dst_row_i,
  input  logic [  6:0]  uop_first_i,
  input  logic [  6:0]  uop_count_i,
  input  logic          uop_partial_i,
  input  logic          uop_pair_i,
  input  logic [  6:0]  uop_tgt_first_i,
  input  logic [  6:0]  uop_tgt_count_i,
  input  logic [  7:0]  uop_window_i,
  input  logic [  7:0]  uop_slot_i,
  input  logic [ 15:0]  uop_src_step_i,
  input  logic [ 15:0]  uop_aux2_row_i,
  input  logic [ 15:0]  uop_dst2_row_i,
  output logic          uop_ready_o,
  output logic          credit_valid_o,
  output logic [rp_pkg::RP_CTX_W-1:0]  credit_ctx_o,
  output logic [  6:0]  credit_count_o,
  output logic          done_valid_o,
  output logic [rp_pkg::RP_CTX_W-1:0]  done_ctx_o,
  output logic          err_valid_o,
  output logic [rp_pkg::RP_CTX_W-1:0]  err_ctx_o,
  output logic [  1:0]  err_code_o,
  // pass
  output logic          pass_valid_o,
  output logic          pass_tag_o,
  output logic [rp_pkg::RP_CTX_W-1:0]  pass_ctx_o,
  output logic [  2:0]  pass_mode_o,
  output logic [  4:0]  pass_log_n_o,
  output logic [  6:0]  pass_src_count_o,
  output logic [  6:0]  pass_dst_count_o,
  output logic [ 15:0]  pass_src_row_o,
  output logic [ 15:0]  pass_aux_row_o,
  output logic [ 15:0]  pass_dst_row_o,
  output logic [  6:0]  pass_gap_at_o,
  output logic [  6:0]  pass_gap_o,
  output logic [ 15:0]  pass_src_step_o,
  output logic [ 15:0]  pass_aux2_row_o,
  output logic [ 15:0]  pass_dst2_row_o,
  output logic [  7:0]  pass_window_o,
  output logic [  7:0]  pass_slot_o,
  output logic          pass_partial_o,
  output logic          pass_pair_o,
  output logic [  5:0]  pass_lift_e_o,
  input  logic          pass_ready_i,
  // constant channels
  input  logic          src_req_valid_i,
  input  logic          src_req_tag_i,
  input  logic [  6:0]  src_req_src_i,
  input  logic          dst_req_valid_i,
  input  logic          dst_req_tag_i,
  input  logic [  6:0]  dst_req_dst_i,
  input  logic          mac_req_valid_i,
  input  logic          mac_req_tag_i,
  input  logic [  6:0]  mac_req_src_i,
  input  logic [  6:0]  mac_req_dst_i,
  output logic [ 63:0]  src_prime_o,
  output logic [ 63:0]  src_qinv_o,
  output logic [ 63:0]  src_ymul_o,
  output logic [127:0]  src_est_o,
  output logic [ 63:0]  dst_prime_o,
  output logic [ 63:0]  dst_qinv_o,
  output logic [ 63:0]  dst_corr_o,
  output logic [ 63:0]  dst_aux_o,
  output logic [ 63:0]  mac_o,
  // rp_bconv events
  input  logic          bconv_done_valid_i,
  input  logic [rp_pkg::RP_CTX_W-1:0]  bconv_done_ctx_i,
  input  logic          bconv_err_valid_i,
  input  logic [rp_pkg::RP_CTX_W-1:0]  bconv_err_ctx_i,
  // lookup
  input  logic          lookup_valid_i,
  input  logic [  2:0]  lookup_set_i,
  input  logic [ 12:0]  lookup_index_i,
  output logic [ 63:0]  lookup_data_o,
  output logic [  7:0]  word_bits_o,
  output logic [  7:0]  limbs_max_o,
  output logic          has_rescale_o
);

  import rp_pkg::*;
  import rp_bconv_pkg::*;

  rp_const_wr_t        const_wr;
  rp_bconv_uop_t       uop;
  rp_done_t            done;
  rp_err_t             err;
  rp_credit_t          credit;
  rp_bconv_pass_t      pass;
  rp_bconv_const_req_t src_req;
  rp_bconv_const_req_t dst_req;
  rp_bconv_const_req_t mac_req;
  rp_bconv_src_const_t src_const;
  rp_bconv_dst_const_t dst_const;
  rp_done_t            bconv_done;
  rp_err_t             bconv_err;

  always_comb begin
    const_wr            = '0;
    const_wr.valid      = wr_valid_i;
    const_wr.conv_valid = wr_conv_valid_i;
    const_wr.set        = wr_set_i;
    const_wr.ctx        = wr_ctx_i;
    const_wr.slot       = wr_slot_i;
    const_wr.index      = wr_index_i;
    const_wr.data       = wr_data_i;

    uop                 = '0;
    uop.hdr.ctx         = uop_ctx_i;
    uop.hdr.skip        = uop_skip_i;
    uop.hdr.wait_unit   = UNIT_NONE;
    uop.op              = rp_bconv_op_e'(uop_op_i);
    uop.set             = uop_set_i;
    uop.log_n           = uop_log_n_i;
    uop.level           = uop_level_i;
    uop.p_count         = uop_p_count_i;
    uop.q_count         = uop_q_count_i;
    uop.a_count         = uop_a_count_i;
    uop.lift_e          = uop_lift_e_i;
    uop.src_row         = uop_src_row_i;
    uop.aux_row         = uop_aux_row_i;
    uop.dst_row         = uop_dst_row_i;
    uop.first           = uop_first_i;
    uop.count           = uop_count_i;
    uop.partial         = uop_partial_i;
    uop.pair            = uop_pair_i;
    uop.tgt_first       = uop_tgt_first_i;
    uop.tgt_count       = uop_tgt_count_i;
    uop.window          = uop_window_i;
    uop.slot            = uop_slot_i;
    uop.src_step        = uop_src_step_i;
    uop.aux2_row        = uop_aux2_row_i;
    uop.dst2_row        = uop_dst2_row_i;

    src_req             = '{valid: src_req_valid_i, tag: src_req_tag_i, src: src_req_src_i, dst: '0};
    dst_req             = '{valid: dst_req_valid_i, tag: dst_req_tag_i, src: '0, dst: dst_req_dst_i};
    mac_req             = '{valid: mac_req_valid_i, tag: mac_req_tag_i, src: mac_req_src_i, dst: mac_req_dst_i};
    bconv_done          = '{valid: bconv_done_valid_i, ctx: bconv_done_ctx_i};
    bconv_err           = '{valid: bconv_err_valid_i, ctx: bconv_err_ctx_i, code: ERR_ECC};
  end

  rp_scale #(
    .CFG(CFG)
  ) u_scale (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .const_wr_i     (const_wr),
    .uop_valid_i    (uop_valid_i),
    .uop_i          (uop),
    .uop_ready_o    (uop_ready_o),
    .done_o         (done),
    .err_o          (err),
    .credit_o       (credit),
    .pass_valid_o   (pass_valid_o),
    .pass_o         (pass),
    .pass_ready_i   (pass_ready_i),
    .src_const_req_i(src_req),
    .src_const_o    (src_const),
    .dst_const_req_i(dst_req),
    .dst_const_o    (dst_const),
    .mac_const_req_i(mac_req),
    .mac_const_o    (mac_o),
    .bconv_done_i   (bconv_done),
    .bconv_err_i    (bconv_err),
    .lookup_valid_i (lookup_valid_i),
    .lookup_set_i   (lookup_set_i),
    .lookup_index_i (lookup_index_i),
    .lookup_data_o  (lookup_data_o)
  );

  assign done_valid_o     = done.valid;
  assign done_ctx_o       = done.ctx;
  assign err_valid_o      = err.valid;
  assign err_ctx_o        = err.ctx;
  assign err_code_o       = err.code;
  assign pass_tag_o       = pass.tag;
  assign pass_ctx_o       = pass.ctx;
  assign pass_mode_o      = pass.mode;
  assign pass_log_n_o     = pass.log_n;
  assign pass_src_count_o = pass.src_count;
  assign pass_dst_count_o = pass.dst_count;
  assign pass_src_row_o   = pass.src_row;
  assign pass_aux_row_o   = pass.aux_row;
  assign pass_dst_row_o   = pass.dst_row;
  assign pass_gap_at_o    = pass.gap_at;
  assign pass_gap_o       = pass.gap;
  assign pass_src_step_o  = pass.src_step;
  assign pass_aux2_row_o  = pass.aux2_row;
  assign pass_dst2_row_o  = pass.dst2_row;
  assign pass_window_o    = pass.window;
  assign pass_slot_o      = pass.slot;
  assign pass_partial_o   = pass.partial;
  assign pass_pair_o      = pass.pair;
  assign pass_lift_e_o    = pass.lift_e;
  assign credit_valid_o   = credit.valid;
  assign credit_ctx_o     = credit.ctx;
  assign credit_count_o   = credit.count;
  assign src_prime_o      = src_const.prime;
  assign src_qinv_o       = src_const.qinv;
  assign src_ymul_o       = src_const.ymul;
  assign src_est_o        = src_const.est;
  assign dst_prime_o      = dst_const.prime;
  assign dst_qinv_o       = dst_const.qinv;
  assign dst_corr_o       = dst_const.corr;
  assign dst_aux_o        = dst_const.aux;
  assign word_bits_o      = 8'(CFG.word_bits);
  assign limbs_max_o      = 8'(CFG.limbs_max);
  assign has_rescale_o    = CFG.has_rescale;

endmodule

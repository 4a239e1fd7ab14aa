// =============================================================================
// rp_bconv.sv : basis conversion array
// =============================================================================

module rp_bconv #(
    parameter rp_pkg::rp_cfg_t CFG = rp_pkg::RP_CFG_W64_FULL,
    parameter type spad_req_t = logic,
    parameter type spad_rsp_t = logic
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
    output spad_req_t                                spad_req_o,
    input  spad_rsp_t                                spad_rsp_i,
    output rp_pkg::rp_done_t                         done_o,
    output rp_pkg::rp_err_t                          err_o,
    output logic                                     busy_o
);

  import rp_pkg::*;
  import rp_bconv_ctl_pkg::*;

  localparam int unsigned WIDTH = CFG.word_bits;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned HALF = LANES * WIDTH;
  localparam int unsigned ROW_W = CFG.banks * RP_BANK_BITS;
  localparam int unsigned F_LAST = f_v_write(WIDTH);
  localparam int unsigned S_LAST = s_out(WIDTH);

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  rp_bconv_front_t [ F_LAST:0] front;
  rp_bconv_back_t  [ S_LAST:0] back;
  logic            [ROW_W-1:0] row_data;
  logic            [ HALF-1:0] y_wdata;
  logic            [ HALF-1:0] y_rdata;
  logic            [ HALF-1:0] key_rdata;
  logic            [WIDTH-1:0] operand_const;
  logic            [WIDTH-1:0] operand_const_neg;
  logic            [WIDTH-1:0] operand_const_side;
  logic            [WIDTH-1:0] operand_const_extra;
  logic            [ HALF-1:0] results;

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
      .spad_req_o     (spad_req_o),
      .spad_rsp_i     (spad_rsp_i),
      .done_o         (done_o),
      .err_o          (err_o),
      .busy_o         (busy_o),
      .front_o        (front),
      .back_o         (back),
      .row_data_o     (row_data),
      .y_wdata_i      (y_wdata),
      .y_rdata_o      (y_rdata),
      .key_rdata_o    (key_rdata),
      .const_o        (operand_const),
      .const_neg_o    (operand_const_neg),
      .const_side_o   (operand_const_side),
      .const_extra_o  (operand_const_extra),
      .results_i      (results)
  );

  // ---------------------------------------------------------------------------
  // Columns
  // ---------------------------------------------------------------------------

  for (genvar column = 0; column < LANES; column++) begin : g_column
    rp_bconv_col #(
        .WIDTH(WIDTH)
    ) u_column (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .front_i      (front),
        .back_i       (back),
        .x_low_i      (row_data[column*WIDTH+:WIDTH]),
        .x_high_i     (row_data[HALF+column*WIDTH+:WIDTH]),
        .y_o          (y_wdata[column*WIDTH+:WIDTH]),
        .y_i          (y_rdata[column*WIDTH+:WIDTH]),
        .key_i        (key_rdata[column*WIDTH+:WIDTH]),
        .const_i      (operand_const),
        .const_neg_i  (operand_const_neg),
        .const_side_i (operand_const_side),
        .const_extra_i(operand_const_extra),
        .result_o     (results[column*WIDTH+:WIDTH])
    );
  end

endmodule

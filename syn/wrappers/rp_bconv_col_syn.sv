// =============================================================================
// rp_bconv_col_syn.sv : one conversion column by configuration, for layout
// =============================================================================

module rp_bconv_col_syn #(
    parameter  int unsigned     CFG_SEL = 2,
    localparam rp_pkg::rp_cfg_t CFG     = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                          (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                          (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                           rp_pkg::RP_CFG_W32_LAYOUT,
    localparam int unsigned     WIDTH   = CFG.word_bits,
    localparam int unsigned     F_LAST  = rp_bconv_ctl_pkg::f_v_write(WIDTH),
    localparam int unsigned     S_LAST  = rp_bconv_ctl_pkg::s_out(WIDTH)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rp_bconv_ctl_pkg::rp_bconv_front_t [ F_LAST:0] front_i,
    input  rp_bconv_ctl_pkg::rp_bconv_back_t  [ S_LAST:0] back_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              [WIDTH-1:0] x_low_i,
    input  logic                              [WIDTH-1:0] x_high_i,
    output logic                              [WIDTH-1:0] y_o,
    input  logic                              [WIDTH-1:0] y_i,
    input  logic                              [WIDTH-1:0] key_i,
    input  logic                              [WIDTH-1:0] const_i,
    input  logic                              [WIDTH-1:0] const_neg_i,
    input  logic                              [WIDTH-1:0] const_side_i,
    input  logic                              [WIDTH-1:0] const_extra_i,
    output logic                              [WIDTH-1:0] result_o
);

  rp_bconv_col #(
      .WIDTH        (WIDTH)
  ) u_column (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .front_i      (front_i),
      .back_i       (back_i),
      .x_low_i      (x_low_i),
      .x_high_i     (x_high_i),
      .y_o          (y_o),
      .y_i          (y_i),
      .key_i        (key_i),
      .const_i      (const_i),
      .const_neg_i  (const_neg_i),
      .const_side_i (const_side_i),
      .const_extra_i(const_extra_i),
      .result_o     (result_o)
  );

endmodule

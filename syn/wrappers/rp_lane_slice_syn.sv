// =============================================================================
// rp_lane_slice_syn.sv : one lane slice by configuration, for layout
// =============================================================================

module rp_lane_slice_syn #(
    parameter  int unsigned     CFG_SEL = 2,
    localparam rp_pkg::rp_cfg_t CFG     = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                          (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                          (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                           rp_pkg::RP_CFG_W32_LAYOUT,
    localparam int unsigned     WIDTH   = CFG.word_bits
) (
    input  logic                            clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rp_pkg::rp_lane_op_e             op_i,
    input  logic                [WIDTH-1:0] a_i,
    input  logic                [WIDTH-1:0] b_i,
    input  logic                [WIDTH-1:0] c_i,
    input  logic                [WIDTH-1:0] d_i,
    input  logic                [WIDTH-1:0] q_s2_i,
    input  logic                [WIDTH-1:0] qinv_s2_i,
    input  logic                [WIDTH-1:0] q_s4_i,
    input  logic                [WIDTH-1:0] r2_s5_i,
    input  logic                [WIDTH-1:0] qinv_s7_i,
    input  logic                [WIDTH-1:0] q_s9_i,
    output logic                [WIDTH-1:0] x_o,
    output logic                [WIDTH-1:0] y_o
);

  rp_lane_slice #(
      .CFG(CFG)
  ) u_slice (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .op_i     (op_i),
      .a_i      (a_i),
      .b_i      (b_i),
      .c_i      (c_i),
      .d_i      (d_i),
      .q_s2_i   (q_s2_i),
      .qinv_s2_i(qinv_s2_i),
      .q_s4_i   (q_s4_i),
      .r2_s5_i  (r2_s5_i),
      .qinv_s7_i(qinv_s7_i),
      .q_s9_i   (q_s9_i),
      .x_o      (x_o),
      .y_o      (y_o)
  );

endmodule

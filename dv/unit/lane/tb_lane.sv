// =============================================================================
// tb_lane.sv : lane array testbench wrapper
// =============================================================================

`include "rp_typedef.svh"

module tb_lane #(
  parameter int unsigned CFG_SEL = 2,
  localparam rp_pkg::rp_cfg_t CFG = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                    (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                    (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                     rp_pkg::RP_CFG_W32_LAYOUT,
  localparam int unsigned VECTOR = CFG.lanes * CFG.word_bits
) (
  input  logic              clk_i,
  /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
  input  logic              rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic              const_valid_i,
  input  logic [       2:0] const_set_i,
  input  logic [      11:0] const_index_i,
  input  logic [      63:0] const_data_i,
  input  logic              req_valid_i,
  input  logic [       3:0] req_op_i,
  input  logic [       2:0] req_set_i,
  input  logic [       5:0] req_prime_i,
  input  logic [      15:0] req_tag_i,
  input  logic [VECTOR-1:0] req_a_i,
  input  logic [VECTOR-1:0] req_b_i,
  input  logic [VECTOR-1:0] req_c_i,
  input  logic [VECTOR-1:0] req_d_i,
  output logic              rsp_valid_o,
  output logic [      15:0] rsp_tag_o,
  output logic [VECTOR-1:0] rsp_x_o,
  output logic [VECTOR-1:0] rsp_y_o,
  output logic [       7:0] word_bits_o,
  output logic [       7:0] lanes_o
);

  `RP_LANE_TYPEDEFS(CFG)

  rp_pkg::rp_const_wr_t const_wr;
  lane_req_t            req;
  lane_rsp_t            rsp;

  always_comb begin
    const_wr.valid = const_valid_i;
    const_wr.set   = const_set_i;
    const_wr.index = const_index_i;
    const_wr.data  = const_data_i;
    req.valid      = req_valid_i;
    req.op         = rp_pkg::rp_lane_op_e'(req_op_i);
    req.set        = req_set_i;
    req.prime      = req_prime_i;
    req.tag        = req_tag_i;
    req.a          = req_a_i;
    req.b          = req_b_i;
    req.c          = req_c_i;
    req.d          = req_d_i;
  end

  rp_lane #(
    .CFG       (CFG),
    .lane_req_t(lane_req_t),
    .lane_rsp_t(lane_rsp_t)
  ) u_lane (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .const_wr_i(const_wr),
    .req_i     (req),
    .rsp_o     (rsp)
  );

  assign rsp_valid_o = rsp.valid;
  assign rsp_tag_o   = rsp.tag;
  assign rsp_x_o     = rsp.x;
  assign rsp_y_o     = rsp.y;
  assign word_bits_o = 8'(CFG.word_bits);
  assign lanes_o     = 8'(CFG.lanes);

endmodule

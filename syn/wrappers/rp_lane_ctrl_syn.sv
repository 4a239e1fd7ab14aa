// =============================================================================
// rp_lane_ctrl_syn.sv : lane dispatcher with flat ports for synthesis
// =============================================================================

`include "rp_typedef.svh"

module rp_lane_ctrl_syn #(
    parameter int unsigned CFG_SEL = 0,
    localparam rp_pkg::rp_cfg_t CFG     = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                          (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                          (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                           rp_pkg::RP_CFG_W32_LAYOUT,
    localparam int unsigned REQ_W = 1 + $bits(
        rp_pkg::rp_lane_op_e
    ) + rp_pkg::RP_SET_W + rp_pkg::RP_PRIME_W + 16 + 4 * CFG.lanes * CFG.word_bits
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             uop_valid_i,
    input  rp_pkg::rp_lane_uop_t             uop_i,
    output logic                             uop_ready_o,
    input  logic                             walk_uop_valid_i,
    input  rp_pkg::rp_lane_uop_t             walk_uop_i,
    output logic                             walk_uop_ready_o,
    output logic                             ntt_uop_valid_o,
    output rp_pkg::rp_lane_uop_t             ntt_uop_o,
    input  logic                             ntt_uop_ready_i,
    input  logic                             ntt_busy_i,
    output logic                             ew_uop_valid_o,
    output rp_pkg::rp_lane_uop_t             ew_uop_o,
    input  logic                             ew_uop_ready_i,
    input  logic                             ew_busy_i,
    input  logic                 [REQ_W-1:0] ntt_lane_req_i,
    input  logic                 [REQ_W-1:0] ew_lane_req_i,
    output logic                 [REQ_W-1:0] lane_req_o,
    input  rp_pkg::rp_done_t                 ntt_done_i,
    input  rp_pkg::rp_done_t                 ew_done_i,
    output rp_pkg::rp_done_t                 done_o,
    input  rp_pkg::rp_err_t                  ntt_err_i,
    input  rp_pkg::rp_err_t                  ew_err_i,
    output rp_pkg::rp_err_t                  err_o,
    output logic                             lookup_valid_o,
    output logic [rp_pkg::RP_SET_W-1:0]      lookup_set_o,
    output logic [rp_pkg::RP_TBL_IDX_W-1:0]  lookup_index_o,
    input  logic [63:0]                      lookup_data_i
);

  `RP_LANE_TYPEDEFS(CFG)

  lane_req_t lane_req;

  rp_lane_ctrl #(
      .CFG       (CFG),
      .lane_req_t(lane_req_t)
  ) u_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .uop_valid_i    (uop_valid_i),
      .uop_i          (uop_i),
      .uop_ready_o    (uop_ready_o),
      .walk_uop_valid_i(walk_uop_valid_i),
      .walk_uop_i      (walk_uop_i),
      .walk_uop_ready_o(walk_uop_ready_o),
      .ntt_uop_valid_o(ntt_uop_valid_o),
      .ntt_uop_o      (ntt_uop_o),
      .ntt_uop_ready_i(ntt_uop_ready_i),
      .ntt_busy_i     (ntt_busy_i),
      .ew_uop_valid_o (ew_uop_valid_o),
      .ew_uop_o       (ew_uop_o),
      .ew_uop_ready_i (ew_uop_ready_i),
      .ew_busy_i      (ew_busy_i),
      .ntt_lane_req_i (lane_req_t'(ntt_lane_req_i)),
      .ew_lane_req_i  (lane_req_t'(ew_lane_req_i)),
      .lane_req_o     (lane_req),
      .ntt_done_i     (ntt_done_i),
      .ew_done_i      (ew_done_i),
      .done_o         (done_o),
      .ntt_err_i      (ntt_err_i),
      .ew_err_i       (ew_err_i),
      .err_o          (err_o),
      .lookup_valid_o (lookup_valid_o),
      .lookup_set_o   (lookup_set_o),
      .lookup_index_o (lookup_index_o),
      .lookup_data_i  (lookup_data_i)
  );

  assign lane_req_o = lane_req;

  if ($bits(lane_req_t) != REQ_W) begin : g_width_check
    $error("rp_lane_ctrl_syn: port width differs from the lane request type");
  end

endmodule

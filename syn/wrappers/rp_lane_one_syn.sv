// =============================================================================
// rp_lane_one_syn.sv : lane array with one slice, for layout
// =============================================================================

`include "rp_typedef.svh"

// The build's configuration with one lane keeps the constant store, the
// constant pipeline and the valid and tag stages at their layout size, so
// this run lays out everything of rp_lane around the slice.
module rp_lane_one_syn #(
    parameter int unsigned CFG_SEL = 2,
    localparam rp_pkg::rp_cfg_t BUILD = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                        (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                        (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                         rp_pkg::RP_CFG_W32_LAYOUT,
    localparam rp_pkg::rp_cfg_t CFG = '{
        word_bits:   BUILD.word_bits,
        lanes:       1,
        banks:       BUILD.banks,
        rows:        BUILD.rows,
        log_n_max:   BUILD.log_n_max,
        limbs_max:   BUILD.limbs_max,
        sets:        BUILD.sets,
        has_rescale: BUILD.has_rescale,
        prng_cores:  BUILD.prng_cores
    },
    localparam int unsigned REQ_W = 1 + $bits(
        rp_pkg::rp_lane_op_e
    ) + rp_pkg::RP_SET_W + rp_pkg::RP_PRIME_W + 16 + 4 * CFG.word_bits,
    localparam int unsigned RSP_W = 1 + 16 + 2 * CFG.word_bits
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  rp_pkg::rp_const_wr_t             const_wr_i,
    input  logic                 [REQ_W-1:0] req_i,
    output logic                 [RSP_W-1:0] rsp_o
);

  `RP_LANE_TYPEDEFS(CFG)

  lane_req_t req;
  lane_rsp_t rsp;

  assign req   = req_i;
  assign rsp_o = rsp;

  rp_lane #(
      .CFG       (CFG),
      .lane_req_t(lane_req_t),
      .lane_rsp_t(lane_rsp_t)
  ) u_lane (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .req_i     (req),
      .rsp_o     (rsp)
  );

  if ($bits(lane_req_t) != REQ_W || $bits(lane_rsp_t) != RSP_W) begin : g_width_check
    $error("rp_lane_one_syn: port widths differ from the lane types");
  end

endmodule

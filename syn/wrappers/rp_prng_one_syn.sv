// =============================================================================
// rp_prng_one_syn.sv : key generator with one core, for layout
// =============================================================================

`include "rp_typedef.svh"

// The build's configuration with one SHAKE128 core keeps the abort register,
// the absorb block, the load select, the sequencer and a writer of two slots
// around one core and its two samplers.
module rp_prng_one_syn #(
    parameter int unsigned CFG_SEL = 2,
    localparam rp_pkg::rp_cfg_t BUILD = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                        (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                        (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                         rp_pkg::RP_CFG_W32_LAYOUT,
    localparam rp_pkg::rp_cfg_t CFG = '{
        word_bits:   BUILD.word_bits,
        lanes:       BUILD.lanes,
        banks:       BUILD.banks,
        rows:        BUILD.rows,
        log_n_max:   BUILD.log_n_max,
        limbs_max:   BUILD.limbs_max,
        sets:        BUILD.sets,
        has_rescale: BUILD.has_rescale,
        prng_cores:  1
    },
    localparam int unsigned SPAD_REQ_W = 2 + rp_pkg::RP_CTX_W + CFG.banks * (rp_pkg::rp_bank_aw(
        CFG
    ) + rp_pkg::RP_BANK_BITS),
    localparam int unsigned SPAD_RSP_W = 3 + rp_pkg::RP_CTX_W + CFG.banks * rp_pkg::RP_BANK_BITS
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  rp_pkg::rp_const_wr_t                     const_wr_i,
    input  logic                                     uop_valid_i,
    input  rp_pkg::rp_stream_uop_t                   uop_i,
    output logic                                     uop_ready_o,
    input  rp_pkg::rp_credit_t                       credit_i,
    input  logic                 [rp_pkg::RP_CTX-1:0] abort_i,
    output rp_pkg::rp_done_t                         done_o,
    output rp_pkg::rp_err_t                          err_o,
    output logic                 [   SPAD_REQ_W-1:0] spad_req_o,
    input  logic                 [   SPAD_RSP_W-1:0] spad_rsp_i,
    output logic                                     busy_o
);

  `RP_SPAD_TYPEDEFS(CFG)

  spad_req_t spad_req;

  rp_prng #(
      .CFG       (CFG),
      .spad_req_t(spad_req_t),
      .spad_rsp_t(spad_rsp_t)
  ) u_prng (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .const_wr_i (const_wr_i),
      .uop_valid_i(uop_valid_i),
      .uop_i      (uop_i),
      .uop_ready_o(uop_ready_o),
      .credit_i   (credit_i),
      .abort_i    (abort_i),
      .done_o     (done_o),
      .err_o      (err_o),
      .spad_req_o (spad_req),
      .spad_rsp_i (spad_rsp_t'(spad_rsp_i)),
      .busy_o     (busy_o)
  );

  assign spad_req_o = spad_req;

  if ($bits(spad_req_t) != SPAD_REQ_W) begin : g_width_check
    $error("rp_prng_one_syn: port widths differ from the request types");
  end

endmodule

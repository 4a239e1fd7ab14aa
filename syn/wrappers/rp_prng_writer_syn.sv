// =============================================================================
// rp_prng_writer_syn.sv : chunk writer with two slots, for layout
// =============================================================================

`include "rp_typedef.svh"

// rp_prng gives its writer twelve slots. Two slots keep every part of the
// writer, with the chunk pick-up reduced to one core's two streams.
module rp_prng_writer_syn #(
    parameter int unsigned CFG_SEL = 2,
    localparam rp_pkg::rp_cfg_t CFG        = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                             (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                             (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                              rp_pkg::RP_CFG_W32_LAYOUT,
    localparam int unsigned WIDTH = CFG.word_bits,
    localparam int unsigned SLOTS = 2,
    localparam int unsigned SEQ_W = 7,
    localparam int unsigned SPAD_REQ_W = 2 + rp_pkg::RP_CTX_W + CFG.banks * (rp_pkg::rp_bank_aw(
        CFG
    ) + rp_pkg::RP_BANK_BITS),
    localparam int unsigned SPAD_RSP_W = 3 + rp_pkg::RP_CTX_W + CFG.banks * rp_pkg::RP_BANK_BITS
) (
    input  logic                                                                clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                                start_i,
    input  logic                                                                clear_i,
    input  logic [  rp_pkg::RP_CTX_W-1:0]                                       ctx_i,
    input  logic [rp_pkg::RP_LOG_N_W-1:0]                                       log_n_i,
    input  logic [                   7:0]                                       window_i,
    input  logic [  rp_pkg::RP_ROW_W-1:0]                                       window_row_i,
    input  logic [             SLOTS-1:0]                                       full_i,
    input  logic [             SLOTS-1:0][ $clog2(rp_pkg::RP_PRNG_CHUNK+1)-1:0] fill_i,
    input  logic [             SLOTS-1:0][                SEQ_W-1:0]            seq_i,
    input  logic [             SLOTS-1:0][rp_pkg::RP_PRNG_CHUNK-1:0][WIDTH-1:0] chunk_i,
    output logic [             SLOTS-1:0]                                       release_o,
    output logic [        SPAD_REQ_W-1:0]                                       spad_req_o,
    input  logic [        SPAD_RSP_W-1:0]                                       spad_rsp_i,
    output logic                                                                done_o,
    output logic                                                                pending_o
);

  `RP_SPAD_TYPEDEFS(CFG)

  spad_req_t spad_req;

  rp_prng_writer #(
      .CFG       (CFG),
      .SLOTS     (SLOTS),
      .SEQ_W     (SEQ_W),
      .spad_req_t(spad_req_t),
      .spad_rsp_t(spad_rsp_t)
  ) u_writer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .clear_i     (clear_i),
      .ctx_i       (ctx_i),
      .log_n_i     (log_n_i),
      .window_i    (window_i),
      .window_row_i(window_row_i),
      .full_i      (full_i),
      .fill_i      (fill_i),
      .seq_i       (seq_i),
      .chunk_i     (chunk_i),
      .release_o   (release_o),
      .spad_req_o  (spad_req),
      .spad_rsp_i  (spad_rsp_t'(spad_rsp_i)),
      .done_o      (done_o),
      .pending_o   (pending_o)
  );

  assign spad_req_o = spad_req;

  if ($bits(spad_req_t) != SPAD_REQ_W) begin : g_width_check
    $error("rp_prng_writer_syn: port widths differ from the request types");
  end

endmodule

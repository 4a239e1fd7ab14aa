// =============================================================================
// rp_prng_seq_syn.sv : key stream sequencer by configuration, for layout
// =============================================================================

module rp_prng_seq_syn #(
    parameter int unsigned CFG_SEL = 2,
    localparam rp_pkg::rp_cfg_t CFG     = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                          (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                          (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                           rp_pkg::RP_CFG_W32_LAYOUT,
    localparam int unsigned WIDTH = CFG.word_bits,
    localparam int unsigned SEQ_W = 7
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  rp_pkg::rp_const_wr_t                            const_wr_i,
    input  logic                                            uop_valid_i,
    input  rp_pkg::rp_stream_uop_t                          uop_i,
    output logic                                            uop_ready_o,
    input  rp_pkg::rp_credit_t                              credit_i,
    input  logic                   [    rp_pkg::RP_CTX-1:0] abort_i,
    output logic                                            job_valid_o,
    input  logic                                            job_ready_i,
    output logic                   [             SEQ_W-1:0] job_seq_o,
    output logic                   [                   7:0] job_digit_o,
    output logic                   [                   7:0] job_limb_o,
    output logic                   [                  31:0] job_chunk_o,
    output logic                   [                 255:0] job_seed_o,
    output logic                   [             WIDTH-1:0] job_prime_o,
    output logic                   [             WIDTH-1:0] job_mask_o,
    output logic                                            start_o,
    output logic                                            clear_o,
    output logic                   [  rp_pkg::RP_CTX_W-1:0] ctx_o,
    output logic                   [rp_pkg::RP_LOG_N_W-1:0] log_n_o,
    output logic                   [                   7:0] window_o,
    output logic                   [  rp_pkg::RP_ROW_W-1:0] window_row_o,
    input  logic                                            written_i,
    input  logic                                            pending_i,
    output rp_pkg::rp_done_t                                done_o,
    output logic                                            busy_o
);

  rp_prng_seq #(
      .CFG  (CFG),
      .SEQ_W(SEQ_W)
  ) u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .const_wr_i  (const_wr_i),
      .uop_valid_i (uop_valid_i),
      .uop_i       (uop_i),
      .uop_ready_o (uop_ready_o),
      .credit_i    (credit_i),
      .abort_i     (abort_i),
      .job_valid_o (job_valid_o),
      .job_ready_i (job_ready_i),
      .job_seq_o   (job_seq_o),
      .job_digit_o (job_digit_o),
      .job_limb_o  (job_limb_o),
      .job_chunk_o (job_chunk_o),
      .job_seed_o  (job_seed_o),
      .job_prime_o (job_prime_o),
      .job_mask_o  (job_mask_o),
      .start_o     (start_o),
      .clear_o     (clear_o),
      .ctx_o       (ctx_o),
      .log_n_o     (log_n_o),
      .window_o    (window_o),
      .window_row_o(window_row_o),
      .written_i   (written_i),
      .pending_i   (pending_i),
      .done_o      (done_o),
      .busy_o      (busy_o)
  );

endmodule

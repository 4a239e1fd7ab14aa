// =============================================================================
// rp_twf_syn.sv : twiddle factory of a chosen configuration
// =============================================================================

module rp_twf_syn #(
    parameter int unsigned CFG_SEL = 0,
    localparam rp_pkg::rp_cfg_t CFG     = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                          (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                          (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                           rp_pkg::RP_CFG_W32_LAYOUT,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned WIDTH = CFG.word_bits,
    localparam int unsigned LOG_L = $clog2(CFG.lanes),
    localparam int unsigned RING = rp_ntt_pkg::twf_ring(CFG),
    localparam int unsigned RING_W = $clog2(RING)
) (
    input  logic                                                           clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable conditions sample the reset too
    input  logic                                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rp_pkg::rp_const_wr_t                                           const_wr_i,
    input  rp_ntt_pkg::ntt_entry_t [rp_ntt_pkg::NTT_QUEUE-1:0]             entry_i,
    input  rp_ntt_pkg::ntt_qptr_t                                          tail_i,
    input  logic                   [rp_ntt_pkg::NTT_QUEUE-1:0]             released_i,
    input  logic                                                           row_tile_i,
    input  rp_ntt_pkg::ntt_qptr_t                                          row_first_i,
    input  logic                   [                      3:0]             row_count_i,
    output rp_ntt_pkg::ntt_qptr_t                                          build_ptr_o,
    output logic                   [               RING_W-1:0]             build_words_o,
    output logic                   [rp_ntt_pkg::NTT_QUEUE-1:0][RING_W-1:0] base_o,
    output rp_ntt_pkg::ntt_qptr_t                                          free_ptr_o,
    input  logic                                                           tw_re_i,
    input  logic                   [               RING_W-1:0]             tw_addr_i,
    input  logic                   [                LOG_L-1:0]             tw_offset_i,
    input  logic                   [                LOG_L-1:0]             tw_mask_i,
    input  logic                   [                      2:0]             tw_shift_i,
    output logic                   [                LANES-1:0][ WIDTH-1:0] tw_o
);

  rp_twf #(
      .CFG(CFG)
  ) u_twf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .const_wr_i   (const_wr_i),
      .entry_i      (entry_i),
      .tail_i       (tail_i),
      .released_i   (released_i),
      .row_tile_i   (row_tile_i),
      .row_first_i  (row_first_i),
      .row_count_i  (row_count_i),
      .build_ptr_o  (build_ptr_o),
      .build_words_o(build_words_o),
      .base_o       (base_o),
      .free_ptr_o   (free_ptr_o),
      .tw_re_i      (tw_re_i),
      .tw_addr_i    (tw_addr_i),
      .tw_offset_i  (tw_offset_i),
      .tw_mask_i    (tw_mask_i),
      .tw_shift_i   (tw_shift_i),
      .tw_o         (tw_o)
  );

endmodule

// =============================================================================
// rp_prng_sampler_syn.sv : one key stream sampler by configuration, for layout
// =============================================================================

// The parameters are those that rp_prng gives each of its twelve samplers.
module rp_prng_sampler_syn #(
    parameter int unsigned CFG_SEL = 2,
    localparam rp_pkg::rp_cfg_t CFG     = (CFG_SEL == 0) ? rp_pkg::RP_CFG_W64_FULL :
                                          (CFG_SEL == 1) ? rp_pkg::RP_CFG_W32_FULL :
                                          (CFG_SEL == 2) ? rp_pkg::RP_CFG_W64_LAYOUT :
                                                           rp_pkg::RP_CFG_W32_LAYOUT,
    localparam int unsigned WIDTH = CFG.word_bits,
    localparam int unsigned SEQ_W = 7,
    localparam bit HOLD = (WIDTH == 32)
) (
    input  logic                                        clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                        clear_i,
    input  logic                                        boundary_i,
    input  logic [                   1343:0]            block_i,
    input  logic                                        load_i,
    input  logic [                WIDTH-1:0]            prime_i,
    input  logic [                WIDTH-1:0]            mask_i,
    input  logic [                SEQ_W-1:0]            seq_i,
    input  logic                                        release_i,
    output logic                                        free_o,
    output logic                                        full_o,
    output logic [$clog2(rp_pkg::RP_PRNG_CHUNK+1)-1:0] fill_o,
    output logic [                SEQ_W-1:0]            seq_o,
    output logic [rp_pkg::RP_PRNG_CHUNK-1:0][WIDTH-1:0] chunk_o
);

  rp_prng_sampler #(
      .CFG  (CFG),
      .SEQ_W(SEQ_W),
      .HOLD (HOLD)
  ) u_sampler (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .boundary_i(boundary_i),
      .block_i   (block_i),
      .load_i    (load_i),
      .prime_i   (prime_i),
      .mask_i    (mask_i),
      .seq_i     (seq_i),
      .release_i (release_i),
      .free_o    (free_o),
      .full_o    (full_o),
      .fill_o    (fill_o),
      .seq_o     (seq_o),
      .chunk_o   (chunk_o)
  );

endmodule

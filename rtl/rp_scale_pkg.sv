// =============================================================================
// rp_scale_pkg.sv : constant selection of a conversion pass
// =============================================================================

package rp_scale_pkg;

  import rp_pkg::*;
  import rp_bconv_pkg::*;

  // source of the target correction constant
  typedef enum logic [1:0] {
    CORR_SET  = 2'd0,  // [-P R^2]_{q_i} of the set
    CORR_CONV = 2'd1,  // [-Q_l R^2]_{p_j} of the context's slot
    CORR_R2   = 2'd2   // R^2 mod p_j of the set
  } rp_scale_corr_e;

  // source of the matrix constant
  typedef enum logic [1:0] {
    MAC_CONV  = 2'd0,   // context's slot, row length l
    MAC_SET   = 2'd1,   // [(P/p_j) R^2]_{q_i}, row length k
    MAC_OMEGA = 2'd2,   // [omega'_i R^2]_{p_j}, row length Q
    MAC_R2    = 2'd3    // R^2 mod q_b of the set, one source
  } rp_scale_mac_e;

  // Constant selection of the pass in flight. Prime indices of source a and
  // target b are src_base + a and dst_base + b, plus gap for b >= gap_at and
  // p_shift instead for b >= p_at (the P primes of a digit's targets, or
  // the Q primes after the channel of Shenoy-Kumaresan).
  typedef struct packed {
    logic [RP_SET_W-1:0]       set;
    logic [RP_CTX_W-1:0]       ctx;
    logic [RP_BCONV_IDX_W-1:0] src_base;
    logic [RP_BCONV_IDX_W-1:0] dst_base;
    logic [RP_BCONV_IDX_W-1:0] stride;
    logic [RP_BCONV_IDX_W-1:0] gap_at;
    logic [RP_BCONV_IDX_W-1:0] gap;
    logic [RP_BCONV_IDX_W-1:0] p_at;
    logic [RP_BCONV_IDX_W-1:0] p_shift;
    logic                      one_prime;  // every target is prime dst_base
    logic                      ymul_conv;
    logic                      conv_slot;  // slot of the context for the conv selections
    logic                      est_theta;
    rp_scale_corr_e            corr;
    logic                      aux;
    logic                      aux_conv;   // aux answers from the context's slot
    logic                      aux_r2;     // aux answers R^2 mod p, read through corr
    rp_scale_mac_e             mac;
  } rp_scale_sel_t;

endpackage

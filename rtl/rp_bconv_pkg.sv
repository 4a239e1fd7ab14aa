// =============================================================================
// rp_bconv_pkg.sv : conversion passes and constant channels
// =============================================================================

package rp_bconv_pkg;

  import rp_pkg::*;

  // ---------------------------------------------------------------------------
  // Pass from rp_scale to rp_bconv
  // ---------------------------------------------------------------------------

  localparam int unsigned RP_BCONV_CONST_LAT = 2;   // constant request to data, cycles
  localparam int unsigned RP_BCONV_IDX_W     = RP_PRIME_W + 1;

  typedef enum logic [2:0] {
    BMODE_EXT    = 3'd0,   // y = [x c]_s, estimate from rho, target sum plus v* times corr (corr holds -S R^2)
    BMODE_LIFT   = 3'd1,   // one source, y = x, exact v = (2y > s), centered lift
    BMODE_TQ     = 3'd2,   // y = x, signed estimate from theta, plus aux times lambda, plus v times corr
    BMODE_IP     = 3'd3,   // digits times per-column key words, plus aux times the partial sums
    BMODE_ILIFT  = 3'd4,   // y = [x c]_s; channel 2^lift_e, then targets plus the signed v term
    BMODE_IFLOOR = 3'd5,   // y = [x c]_s; targets plus aux times their own limb, no v
    BMODE_ISK    = 3'd6    // y = [x c]_s; channel m_sk with aux times the m_sk limb, then targets plus v term
  } rp_bconv_mode_e;

  // BMODE_ILIFT and BMODE_ISK have a redundant channel. Its target index in the
  // constant requests is 0 and stored target b has index b + 1; dst_count counts
  // the stored targets only. The channel's sum is reduced (low lift_e bits, or
  // modulo its prime m_sk), centred into a signed v held per column, and never
  // written. Each stored target then adds the term u corr + (v < 0 ? aux : 0)
  // with u = [v]_m, corr = [K R^2] and aux = [-m K R^2] of that target.
  function automatic logic rp_bconv_has_channel(rp_bconv_mode_e mode);
    return (mode == BMODE_ILIFT) || (mode == BMODE_ISK);
  endfunction

  // Source a is limb src_row + a rows_per_limb, target b is limb dst_row + b rows_per_limb,
  // or dst_row + (b + gap) rows_per_limb for b >= gap_at.
  // BMODE_IP has src_count digits at src_row + a src_step and two targets: half 0 at
  // dst_row with keys at aux_row, half 1 at dst2_row with keys at aux2_row. The key
  // of digit a is limb (slot + a) mod window of its window.
  // Two passes can be in flight. tag tells their constant requests apart, and
  // a pass takes the tag of the pass two before it only after that one is done.
  typedef struct packed {
    logic                      tag;
    logic [RP_CTX_W-1:0]       ctx;
    rp_bconv_mode_e            mode;
    logic [RP_LOG_N_W-1:0]     log_n;
    logic [RP_BCONV_IDX_W-1:0] src_count;
    logic [RP_BCONV_IDX_W-1:0] dst_count;
    logic [RP_ROW_W-1:0]       src_row;
    logic [RP_ROW_W-1:0]       aux_row;   // BMODE_TQ: limb aux_row + b rows_per_limb goes with target b
    logic [RP_ROW_W-1:0]       dst_row;
    logic [RP_BCONV_IDX_W-1:0] gap_at;    // first target placed above the gap
    logic [RP_BCONV_IDX_W-1:0] gap;       // limbs skipped, 0 for none
    logic [RP_ROW_W-1:0]       src_step;  // BMODE_IP
    logic [RP_ROW_W-1:0]       aux2_row;  // BMODE_IP
    logic [RP_ROW_W-1:0]       dst2_row;  // BMODE_IP
    logic [7:0]                window;    // BMODE_IP
    logic [7:0]                slot;      // BMODE_IP
    logic                      partial;   // BMODE_IP: add aux times the sums at dst_row and dst2_row
    logic                      pair;      // BMODE_IP: both key halves in the window at aux_row
    logic [5:0]                lift_e;    // BMODE_ILIFT: channel modulus 2^lift_e
  } rp_bconv_pass_t;

  // ---------------------------------------------------------------------------
  // Constant channels, indices relative to the pass
  // ---------------------------------------------------------------------------

  // per source a: its prime, -s^-1 mod R, the Montgomery multiplier of y and
  // the 128-bit estimate constant (rho, or theta' for BMODE_TQ)
  typedef struct packed {
    logic [63:0]  prime;
    logic [63:0]  qinv;
    logic [63:0]  ymul;
    logic [127:0] est;
  } rp_bconv_src_const_t;

  // per target b: its prime, -p^-1 mod R, the R^2-scaled coefficient of v
  // (corr) and of the aux limb (lambda, or R^2 mod p for the partial sums of BMODE_IP).
  // Integer modes: a stored target of BMODE_ILIFT or BMODE_ISK has K in corr and
  // -m K in aux; the channel of BMODE_ISK has m_sk in prime and the constant of
  // the m_sk limb in aux; a target of BMODE_IFLOOR has the constant of its own
  // limb in aux. The channel of BMODE_ILIFT uses no target constant.
  typedef struct packed {
    logic [63:0] prime;
    logic [63:0] qinv;
    logic [63:0] corr;
    logic [63:0] aux;
  } rp_bconv_dst_const_t;

  typedef struct packed {
    logic                      valid;
    logic                      tag;        // of the pass that asks
    logic [RP_BCONV_IDX_W-1:0] src;
    logic [RP_BCONV_IDX_W-1:0] dst;
  } rp_bconv_const_req_t;

endpackage

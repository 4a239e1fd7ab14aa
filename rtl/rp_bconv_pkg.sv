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

  typedef enum logic [1:0] {
    BMODE_EXT  = 2'd0,   // y = [x c]_s, estimate from rho, target sum plus v* times corr (corr holds -S R^2)
    BMODE_LIFT = 2'd1,   // one source, y = x, exact v = (2y > s), centered lift
    BMODE_TQ   = 2'd2    // y = x, signed estimate from theta, plus aux times lambda, plus v times corr
  } rp_bconv_mode_e;

  // Source a is limb src_row + a rows_per_limb, target b is limb dst_row + b rows_per_limb.
  typedef struct packed {
    logic [RP_CTX_W-1:0]       ctx;
    rp_bconv_mode_e            mode;
    logic [RP_LOG_N_W-1:0]     log_n;
    logic [RP_BCONV_IDX_W-1:0] src_count;
    logic [RP_BCONV_IDX_W-1:0] dst_count;
    logic [RP_ROW_W-1:0]       src_row;
    logic [RP_ROW_W-1:0]       aux_row;   // BMODE_TQ: limb aux_row + b rows_per_limb goes with target b
    logic [RP_ROW_W-1:0]       dst_row;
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
  // (corr) and of the aux limb (lambda)
  typedef struct packed {
    logic [63:0] prime;
    logic [63:0] qinv;
    logic [63:0] corr;
    logic [63:0] aux;
  } rp_bconv_dst_const_t;

  typedef struct packed {
    logic                      valid;
    logic [RP_BCONV_IDX_W-1:0] src;
    logic [RP_BCONV_IDX_W-1:0] dst;
  } rp_bconv_const_req_t;

endpackage

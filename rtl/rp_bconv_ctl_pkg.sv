// =============================================================================
// rp_bconv_ctl_pkg.sv : basis conversion pipeline stages and control words
// =============================================================================

package rp_bconv_ctl_pkg;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned CHUNK   = 64;   // adder chunk per pipeline stage
  localparam int unsigned EST_C_W = 128;  // rho or theta'
  localparam int unsigned ENTRY_W = 6;    // y buffer entries of one block
  localparam int unsigned SLOT_W  = 5;    // result rows
  localparam int unsigned BUFFERS = 3;    // y, key and v buffers

  function automatic int unsigned chunks(int unsigned width);
    return (width + CHUNK - 1) / CHUNK;
  endfunction

  // lazy target sum: 64 products of two words, the aux product and v times corr
  function automatic int unsigned acc_w(int unsigned word);
    return 2 * word + 6;
  endfunction

  // signed product of a word and the 128-bit estimate constant
  function automatic int unsigned est_prod_w(int unsigned word);
    return word + EST_C_W + 1;
  endfunction

  // signed sum of 64 estimate terms of up to 63 + word bits, plus the rounding half
  function automatic int unsigned est_w(int unsigned word);
    return word + 72;
  endfunction

  // v as a signed value
  function automatic int unsigned v_w(int unsigned word);
    return est_w(word) - 64;
  endfunction

  // ---------------------------------------------------------------------------
  // Front stages, counted from the first use of a read coefficient
  // ---------------------------------------------------------------------------

  // y from the Montgomery multiplier in stage 6, canonical in 7
  localparam int unsigned F_Z = 8;  // y buffer write, lift v write, estimate resolve

  function automatic int unsigned f_acc(int unsigned word);
    return F_Z + chunks(est_prod_w(word));
  endfunction

  function automatic int unsigned f_bias(int unsigned word);
    return f_acc(word) + 1;
  endfunction

  function automatic int unsigned f_sum(int unsigned word);
    return f_acc(word) + 2;
  endfunction

  function automatic int unsigned f_v(int unsigned word);
    return f_sum(word) + chunks(est_w(word));
  endfunction

  function automatic int unsigned f_v_write(int unsigned word);
    return f_v(word) + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Reducer stages, counted from the accumulator output
  // ---------------------------------------------------------------------------

  function automatic int unsigned r_first(int unsigned word);
    return chunks(acc_w(word));
  endfunction

  function automatic int unsigned r_second(int unsigned word);
    return r_first(word) + 3 + chunks(acc_w(word) + 1 - word);
  endfunction

  function automatic int unsigned r_final(int unsigned word);
    return r_second(word) + 3 + chunks(word + 1);
  endfunction

  function automatic int unsigned red_lat(int unsigned word);
    return r_final(word) + 2;
  endfunction

  // ---------------------------------------------------------------------------
  // Back stages, counted from the term issue
  // ---------------------------------------------------------------------------

  // y buffer read data in stage 1, products in stage 3
  localparam int unsigned S_OPERAND = rp_bconv_pkg::RP_BCONV_CONST_LAT;  // constants arrive
  localparam int unsigned S_ACC     = S_OPERAND + 2;
  localparam int unsigned S_RED     = S_ACC + 1;

  function automatic int unsigned s_out(int unsigned word);
    return S_RED + red_lat(word);
  endfunction

  // ---------------------------------------------------------------------------
  // Pass kinds
  // ---------------------------------------------------------------------------

  function automatic logic has_estimate(rp_bconv_pkg::rp_bconv_mode_e mode);
    return (mode == rp_bconv_pkg::BMODE_EXT) || (mode == rp_bconv_pkg::BMODE_TQ);
  endfunction

  function automatic logic integer_mode(rp_bconv_pkg::rp_bconv_mode_e mode);
    return mode inside {rp_bconv_pkg::BMODE_ILIFT, rp_bconv_pkg::BMODE_IFLOOR, rp_bconv_pkg::BMODE_ISK};
  endfunction

  // low bits of the ILIFT channel sum, enough for lift_e up to 32
  localparam int unsigned LOW_W = 32;

  // The channel's v is written in the cycle after the stage given here, so a
  // term issued in the cycle after that reads it at S_OPERAND.
  function automatic int unsigned v_ready_stage(rp_bconv_pkg::rp_bconv_mode_e mode, int unsigned word);
    return (mode == rp_bconv_pkg::BMODE_ILIFT) ? S_ACC : s_out(word) - S_OPERAND;
  endfunction

  // ---------------------------------------------------------------------------
  // Blocks and result rows
  // ---------------------------------------------------------------------------

  // block held in one of the three y buffers, up to four in flight
  typedef struct packed {
    rp_bconv_pkg::rp_bconv_mode_e            mode;
    logic [rp_bconv_pkg::RP_BCONV_IDX_W-1:0] src_count;
    logic [rp_bconv_pkg::RP_BCONV_IDX_W-1:0] dst_count;
    logic [rp_pkg::RP_ROW_W-1:0]             dst_row;
    logic [rp_pkg::RP_ROW_W-1:0]             dst2_row;
    logic [rp_bconv_pkg::RP_BCONV_IDX_W-1:0] gap_at;
    logic [rp_bconv_pkg::RP_BCONV_IDX_W-1:0] gap;
    logic                                    partial;
    logic [3:0]                              limb_shift;
    logic [5:0]                              lift_e;
    logic [rp_pkg::RP_ROW_W-1:0]             row;
    logic                                    last;
    logic                                    tag;
    logic [rp_pkg::RP_CTX_W-1:0]             ctx;
  } rp_bconv_block_t;

  // a granted read, until its data returns
  typedef struct packed {
    logic                                    valid;
    logic                                    aux;
    logic                                    key;
    rp_bconv_pkg::rp_bconv_mode_e            mode;
    logic [1:0]                              block;
    logic [1:0]                              buffer;
    logic [rp_bconv_pkg::RP_BCONV_IDX_W-1:0] entry;
    logic                                    first;
    logic                                    last_src;
    logic                                    block_last;
    logic                                    tag;
    logic [rp_pkg::RP_CTX_W-1:0]             ctx;
  } rp_bconv_read_t;

  // scratchpad row of a result row, written once its target is issued
  typedef struct packed {
    logic [rp_pkg::RP_ROW_W-1:0] row;
    logic [rp_pkg::RP_CTX_W-1:0] ctx;
    logic                        last;
  } rp_bconv_meta_t;

  // ---------------------------------------------------------------------------
  // Control words, shared by every column
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    TERM_SRC = 2'd0,  // y_a times mac(a, b)
    TERM_AUX = 2'd1,  // x'_b times aux_b
    TERM_VLO = 2'd2,  // low word of |v| times corr_b, or p_b - corr_b when v < 0; integer: u corr_b + (v < 0) aux_b
    TERM_VHI = 2'd3   // high bits of |v|, one word up
  } rp_bconv_term_e;

  typedef struct packed {
    logic                         valid;
    logic                         high;         // second coefficient of the column
    logic                         aux;          // stored only: aux limb of BMODE_TQ, every row of BMODE_IP
    logic                         key;          // BMODE_IP key row, stored in the key buffer
    rp_bconv_pkg::rp_bconv_mode_e mode;
    logic [1:0]                   block;        // of four in flight
    logic [1:0]                   buffer;       // y, key and v buffer of the block
    logic [ENTRY_W-1:0]           entry;
    logic                         first;        // first source of the block
    logic                         last_src;
    logic                         block_last;   // last read of the block
    logic [63:0]                  prime;
    logic [63:0]                  qinv;
    logic [63:0]                  ymul;
    logic [EST_C_W-1:0]           est;
  } rp_bconv_front_t;

  typedef struct packed {
    logic                         valid;
    logic                         high;
    rp_bconv_term_e               term;
    rp_bconv_pkg::rp_bconv_mode_e mode;
    logic [1:0]                   block;
    logic [1:0]                   buffer;
    logic                         first;        // first term of the target
    logic                         last;
    logic                         channel;      // redundant channel, reduced into v
    logic [5:0]                   lift_e;
    logic [SLOT_W-1:0]            slot;
    logic [63:0]                  prime;        // target, from S_ACC on
    logic [63:0]                  qinv;
  } rp_bconv_back_t;

endpackage

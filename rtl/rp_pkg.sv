// =============================================================================
// rp_pkg.sv : shared configuration, types and micro-operations
// =============================================================================

package rp_pkg;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned word_bits;    // coefficient word, 64 or 32
    int unsigned lanes;        // Montgomery lanes
    int unsigned banks;        // scratchpad banks of 128 data bits
    int unsigned rows;         // scratchpad rows (bank depth)
    int unsigned log_n_max;    // largest ring dimension, log2
    int unsigned limbs_max;    // primes per parameter set, Q and P together
    int unsigned sets;         // resident parameter sets
    bit          has_rescale;  // rescale command built
    int unsigned prng_cores;   // SHAKE128 cores of the key generator, 1 to 6
  } rp_cfg_t;

  localparam rp_cfg_t RP_CFG_W64_FULL = '{
    word_bits:   64,
    lanes:       64,
    banks:       64,
    rows:        8192,
    log_n_max:   16,
    limbs_max:   64,
    sets:        8,
    has_rescale: 1'b1,
    prng_cores:  6
  };

  localparam rp_cfg_t RP_CFG_W32_FULL = '{
    word_bits:   32,
    lanes:       128,
    banks:       64,
    rows:        8192,
    log_n_max:   16,
    limbs_max:   64,
    sets:        8,
    has_rescale: 1'b0,
    prng_cores:  6
  };

  localparam rp_cfg_t RP_CFG_W64_LAYOUT = '{
    word_bits:   64,
    lanes:       8,
    banks:       8,
    rows:        2048,
    log_n_max:   12,
    limbs_max:   16,
    sets:        8,
    has_rescale: 1'b1,
    prng_cores:  6
  };

  localparam rp_cfg_t RP_CFG_W32_LAYOUT = '{
    word_bits:   32,
    lanes:       8,
    banks:       4,
    rows:        4096,
    log_n_max:   12,
    limbs_max:   16,
    sets:        8,
    has_rescale: 1'b0,
    prng_cores:  6
  };

  // ---------------------------------------------------------------------------
  // Fixed sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned RP_LOG_N_MIN    = 10;
  localparam int unsigned RP_BANK_BITS    = 128;   // data bits per bank word
  localparam int unsigned RP_ECC_BITS     = 144;   // two (72,64) codewords
  localparam int unsigned RP_ROW_W        = 16;    // row fields in micro-operations
  localparam int unsigned RP_CTX          = 16;    // contexts in flight
  localparam int unsigned RP_CTX_W        = $clog2(RP_CTX);
  localparam int unsigned RP_CTX_COUNT_W  = $clog2(RP_CTX + 1);
  localparam int unsigned RP_CONV_CTX     = 8;     // contexts with conversion constant slots
  localparam int unsigned RP_CONV_CTX_W   = $clog2(RP_CONV_CTX);
  localparam int unsigned RP_HANDLES      = 64;
  localparam int unsigned RP_HANDLE_W     = 6;
  localparam int unsigned RP_SET_W        = 3;
  localparam int unsigned RP_PRIME_W      = 6;
  localparam int unsigned RP_LOG_N_W      = 5;
  localparam int unsigned RP_ADDR_W       = 64;    // AXI address
  localparam int unsigned RP_AXI_DATA_W   = 512;
  localparam int unsigned RP_AXI_STRB_W   = RP_AXI_DATA_W / 8;
  localparam int unsigned RP_AXI_ID_W     = 4;
  localparam int unsigned RP_AXI_BURST    = 16;    // beats in a full burst
  localparam int unsigned RP_AXI_OUTSTAND = 32;    // reads and write bursts per port
  localparam int unsigned RP_LITE_ADDR_W  = 12;
  localparam int unsigned RP_LITE_DATA_W  = 32;
  localparam int unsigned RP_DESC_BYTES   = 64;
  localparam int unsigned RP_CPL_BYTES    = 16;
  localparam int unsigned RP_EVT_W        = 14;    // event counter width
  localparam int unsigned RP_LANE_LAT     = 12;    // rp_lane input to output, cycles
  localparam int unsigned RP_SPAD_LAT     = 4;     // grant to read data, cycles
  localparam int unsigned RP_TBL_WORDS    = 8192;  // parameter-set table, 64-bit words
  localparam int unsigned RP_TBL_IDX_W    = 13;    // word index of a table
  localparam int unsigned RP_CONV_WORDS   = 1312;  // conversion table, largest (modup int, l = 32, k_a = 32)
  localparam int unsigned RP_KEY_LEVEL_SHIFT = 16;  // digit-constant entry of a level, 64 KiB
  localparam int unsigned RP_PRNG_CHUNK   = 128;   // coefficients per SHAKE128 stream

  // ---------------------------------------------------------------------------
  // Derived sizes
  // ---------------------------------------------------------------------------

  function automatic int unsigned rp_clog2(int unsigned value);
    int unsigned result = 0;
    while ((32'd1 << result) < value) result++;
    return result;
  endfunction

  // coefficients in one 128-bit bank word
  function automatic int unsigned rp_coef_per_word(rp_cfg_t cfg);
    return RP_BANK_BITS / cfg.word_bits;
  endfunction

  // coefficients in one scratchpad row
  function automatic int unsigned rp_row_coefs(rp_cfg_t cfg);
    return 2 * cfg.lanes;
  endfunction

  function automatic int unsigned rp_row_bytes(rp_cfg_t cfg);
    return cfg.banks * RP_BANK_BITS / 8;
  endfunction

  // largest digit-group size g of key switching
  function automatic int unsigned rp_group_max(rp_cfg_t cfg);
    return cfg.limbs_max / 4;
  endfunction

  function automatic int unsigned rp_bank_aw(rp_cfg_t cfg);
    return rp_clog2(cfg.rows);
  endfunction

  function automatic int unsigned rp_log_banks(rp_cfg_t cfg);
    return rp_clog2(cfg.banks);
  endfunction

  // ---------------------------------------------------------------------------
  // Command set
  // ---------------------------------------------------------------------------

  typedef enum logic [7:0] {
    OP_BASIS   = 8'h01,
    OP_LOAD    = 8'h02,
    OP_STORE   = 8'h03,
    OP_NTT     = 8'h04,
    OP_INTT    = 8'h05,
    OP_ADD     = 8'h06,
    OP_SUB     = 8'h07,
    OP_MUL     = 8'h08,
    OP_MAC     = 8'h09,
    OP_KSW     = 8'h0a,
    OP_AUTO    = 8'h0b,
    OP_RESCALE = 8'h0c,
    OP_TQSCALE = 8'h0d,
    OP_MODUP   = 8'h0e,
    OP_MODDOWN = 8'h0f,
    OP_FENCE   = 8'h10,
    OP_HOIST   = 8'h12,
    OP_HROT    = 8'h13
  } rp_opcode_e;

  typedef enum logic [7:0] {
    ST_OK          = 8'h00,
    ST_INVALID     = 8'h01,
    ST_MEM_ERROR   = 8'h02,
    ST_ECC_ERROR   = 8'h03,
    ST_POISONED    = 8'h04,
    ST_UNSUPPORTED = 8'h05,
    ST_LINK_ERROR  = 8'h06
  } rp_status_e;

  // detail byte of an invalid command
  typedef enum logic [7:0] {
    INV_NONE       = 8'h00,
    INV_OPCODE     = 8'h01,
    INV_HANDLE     = 8'h02,
    INV_SET        = 8'h03,
    INV_LEVEL      = 8'h04,
    INV_REGION     = 8'h05,
    INV_DOMAIN     = 8'h06,
    INV_SHAPE      = 8'h07,
    INV_DNUM       = 8'h08,
    INV_T          = 8'h09,
    INV_BUILD      = 8'h0a,
    INV_ALIGN      = 8'h0b,
    INV_WINDOW     = 8'h0c,
    INV_AUTO_K     = 8'h0d,
    INV_OVERLAP    = 8'h0e,
    INV_EXP        = 8'h0f
  } rp_invalid_e;

  // limbs after the Q primes of a handle
  typedef enum logic [1:0] {
    EXT_NONE = 2'd0,
    EXT_P    = 2'd1,   // the set's P primes, prime indices Q to Q + k - 1
    EXT_A    = 2'd2    // the set's auxiliary primes, prime indices Q + k on
  } rp_ext_e;

  localparam int unsigned RP_LIFT_E_MIN = 16;   // input-side modulus 2^e of modup int
  localparam int unsigned RP_LIFT_E_MAX = 32;

  // ---------------------------------------------------------------------------
  // Descriptor (64 bytes, eight little-endian 64-bit words)
  // ---------------------------------------------------------------------------

  // word 3 bits [31:24], by command
  typedef union packed {
    logic [7:0] drop;          // rescale: Q primes dropped, 0 taken as 1
    logic [7:0] tprimes;       // ksw, auto: T primes r' of a KLSS key, 0 for a hybrid key
  } rp_desc_byte3_u;

  typedef struct packed {
    logic [63:0] word7;
    logic [63:0] word6;
    logic [63:0] word5;
    logic [63:0] t;            // tqscale plaintext modulus
    logic [31:0] auto_k;       // auto, hrot: exponent k
    rp_desc_byte3_u byte3;     // rescale: drop; ksw, auto: tprimes
    logic [7:0]  lift_e;       // modup int: input-side modulus 2^e
    logic [7:0]  window;       // ksw, auto, hrot: key window w in limb-digits
    logic [7:0]  group;        // ksw, auto, hrot: digit-group size g
    logic [63:0] addr;         // load, store: handle image; basis: table; ksw, auto, hoist, hrot: key record
    logic [7:0]  reserved1;
    logic [7:0]  dnum;         // ksw, auto, hoist
    logic [9:0]  reserved0;
    logic [1:0]  sel_b;        // 0 all polynomials, k+1 polynomial k
    logic [1:0]  sel_a;
    logic [1:0]  sel_d;
    logic [15:0] scratch_row;  // base row of the scratch handle
    logic [15:0] dst_row;      // base row of a created destination
    logic        reserved_f;
    logic        int_form;     // modup, tqscale: integer-only form
    logic        ext_high;     // load: extension bit 1 (A)
    logic        create;       // element-wise, ntt, intt: destination created at dst_row
    logic [1:0]  polys;        // load: polynomial count 1 to 3
    logic        p_present;    // load: extension bit 0 (P)
    logic        eval;         // load: evaluation domain
    logic [7:0]  level;        // load: Q limbs
    logic [4:0]  reserved_s;
    logic [2:0]  set;          // basis, load
    logic [7:0]  scratch;      // scratch handle
    logic [7:0]  src_b;
    logic [7:0]  src_a;
    logic [7:0]  dst;
    logic [7:0]  opcode;
  } rp_desc_t;

  // completion record (16 bytes, the first 16 of a 64-byte beat)
  typedef struct packed {
    logic [31:0] retire_cycle;
    logic [31:0] start_cycle;
    logic [7:0]  dst;
    logic [7:0]  detail;
    logic [7:0]  status;
    logic [7:0]  opcode;
    logic [31:0] seq;
  } rp_cpl_t;

  // ---------------------------------------------------------------------------
  // Parameter-set table (64-bit word offsets)
  // ---------------------------------------------------------------------------

  localparam int unsigned TBL_HEADER   = 0;     // log_n, q count, p count, auxiliary count
  localparam int unsigned TBL_T        = 1;     // plaintext modulus
  localparam int unsigned TBL_PRIME    = 64;    // q_0 .. q_{Q-1}, p_0 .. p_{P-1}
  localparam int unsigned TBL_QINV     = 128;   // -q^-1 mod R
  localparam int unsigned TBL_R2       = 192;   // R^2 mod q
  localparam int unsigned TBL_HALF     = 256;   // 2^-1 R mod q
  localparam int unsigned TBL_SEED     = 512;   // 32 per prime: psi^(2^k) R, then psi^-(2^k) R
  localparam int unsigned TBL_SEED_INV = 16;    // offset of the inverse seeds in a prime's 32
  localparam int unsigned TBL_CONV     = 2560;  // basis conversion and scaling constants

  // conversion and scaling constants, i a Q prime, j a P prime, m a Q prime above i
  localparam int unsigned TBL_RECIP    = 2560;  // 2 per prime: floor(2^128 / q), low word first
  localparam int unsigned TBL_MD_YINV  = 2688;  // [(P/p_j)^-1 R]_{p_j}
  localparam int unsigned TBL_MD_CORR  = 2752;  // [-P R^2]_{q_i}
  localparam int unsigned TBL_MD_PINV  = 2816;  // [P^-1 R]_{q_i}
  localparam int unsigned TBL_TQ_LAMBDA = 2880; // [lambda_j R^2]_{p_j}
  localparam int unsigned TBL_TQ_THETA = 2944;  // 2 per Q prime: theta'_i, 127 fraction bits, low word first
  localparam int unsigned TBL_MD_MAC   = 3072;  // at i k + j: [(P/p_j) R^2]_{q_i}
  localparam int unsigned TBL_TQ_OMEGA = 4096;  // at j Q + i: [omega'_i R^2]_{p_j}
  localparam int unsigned TBL_RS_QINV  = 5120;  // at m (m - 1) / 2 + i: [q_m^-1 R]_{q_i}

  // conversion table of modup (64-bit word offsets from its address), l sources and k targets
  localparam int unsigned CONV_YINV    = 64;    // [(Q_l/q_s)^-1 R]_{q_s}
  localparam int unsigned CONV_CORR    = 128;   // [-Q_l R^2]_{p_j}
  localparam int unsigned CONV_MAC     = 256;   // at j l + s: [(Q_l/q_s) R^2]_{p_j}

  // integer-only tables: target b of a pass has corr at CONV_CORR + b, aux at
  // CONV_AUX + b and matrix row b at CONV_MAC + b sources; target 0 of the lift
  // and of Shenoy-Kumaresan is the redundant channel
  localparam int unsigned CONV_AUX     = 192;
  localparam int unsigned CONV_SK_WORD = 2048;  // Shenoy-Kumaresan part of a tqscale int table

  localparam int unsigned TBL_PART       = 2;    // tiles, largest Q and P shares
  localparam int unsigned TBL_Q_SHARE    = 8;    // byte t: first Q prime of tile t
  localparam int unsigned TBL_P_SHARE    = 16;   // byte t: first P prime of tile t, from p_0

  typedef struct packed {
    logic        valid;
    logic [4:0]  log_n;
    logic [7:0]  q_count;
    logic [7:0]  p_count;
    logic [7:0]  a_count;      // auxiliary primes, 0 or 2 and more
    logic [63:0] t;
    logic [6:0]  tiles;        // tiles holding the set, 1 if not partitioned
    logic [6:0]  own_q_first;  // first Q prime of this tile
    logic [6:0]  own_q_count;
    logic [6:0]  own_p_first;  // first P prime of this tile, counted from p_0
    logic [6:0]  own_p_count;
    logic [6:0]  q_share_max;  // largest Q share of any tile
    logic [6:0]  p_share_max;  // largest P share of any tile
  } rp_set_info_t;

  // One table word, broadcast to every constant store. valid marks a word of
  // the parameter-set table of a basis; conv_valid a word of the conversion
  // table that a modup fetches for context ctx, into its constant slot slot.
  typedef struct packed {
    logic                    valid;
    logic                    conv_valid;
    logic [RP_SET_W-1:0]     set;
    logic [RP_CTX_W-1:0]     ctx;
    logic                    slot;
    logic [RP_TBL_IDX_W-1:0] index;
    logic [63:0]             data;
  } rp_const_wr_t;

  // ---------------------------------------------------------------------------
  // Micro-operations
  // ---------------------------------------------------------------------------

  // UNIT_LINK_RX events are the exchanges a context has received, in exchange
  // order; the other units report one event per micro-operation
  typedef enum logic [3:0] {
    UNIT_DMA_CT  = 4'd0,
    UNIT_DMA_KEY = 4'd1,
    UNIT_LANE    = 4'd2,
    UNIT_CSR     = 4'd3,
    UNIT_BCONV   = 4'd4,
    UNIT_AUTO    = 4'd5,
    UNIT_PRNG    = 4'd6,
    UNIT_LINK_TX = 4'd7,
    UNIT_LINK_RX = 4'd8,
    UNIT_NONE    = 4'd9
  } rp_unit_e;

  localparam int unsigned RP_UNITS = 10;

  // scratchpad requesters, in order of priority
  localparam int unsigned SPAD_NTT     = 0;
  localparam int unsigned SPAD_EW      = 1;
  localparam int unsigned SPAD_DMA_CT  = 2;
  localparam int unsigned SPAD_DMA_KEY = 3;
  localparam int unsigned SPAD_BCONV   = 4;
  localparam int unsigned SPAD_AUTO    = 5;
  localparam int unsigned SPAD_PRNG    = 6;
  localparam int unsigned SPAD_LINK    = 7;
  localparam int unsigned RP_SPAD_PORTS = 8;

  typedef struct packed {
    logic [RP_CTX_W-1:0] ctx;
    logic                skip;        // context poisoned: signal done, do nothing
    rp_unit_e            wait_unit;   // start once this unit's event count
    logic [RP_EVT_W-1:0] wait_count;  // for ctx reaches wait_count
  } rp_uop_hdr_t;

  typedef enum logic [3:0] {
    LOP_ADD  = 4'd0,   // a + b
    LOP_SUB  = 4'd1,   // a - b
    LOP_MUL  = 4'd2,   // a * b
    LOP_MAC  = 4'd3,   // a * b + c
    LOP_FMS  = 4'd4,   // (a - b) * cR + d, c a constant in Montgomery form
    LOP_COPY = 4'd5,   // a
    LOP_SMUL = 4'd6,   // (a - b) * cR, c a constant in Montgomery form
    LOP_NTT  = 4'd8,   // forward transform of one limb
    LOP_INTT = 4'd9,   // inverse transform of one limb
    LOP_CT   = 4'd12,  // butterfly: x = a + bc, y = a - bc, c a twiddle in Montgomery form
    LOP_GS   = 4'd13   // butterfly: x = (a + b) / 2, y = (a - b)c, c a halved twiddle in Montgomery form
  } rp_lane_op_e;

  typedef struct packed {
    rp_uop_hdr_t                 hdr;
    rp_lane_op_e                 op;
    logic [RP_SET_W-1:0]         set;
    logic [RP_PRIME_W-1:0]       prime;
    logic [RP_LOG_N_W-1:0]       log_n;
    logic [RP_ROW_W-1:0]         src_a;
    logic [RP_ROW_W-1:0]         src_b;
    logic [RP_ROW_W-1:0]         src_c;
    logic [RP_ROW_W-1:0]         dst;
    logic                        lookup;     // constant holds a table word index of set
    logic [63:0]                 constant;   // LOP_FMS and LOP_SMUL multiplier, Montgomery form
  } rp_lane_uop_t;

  typedef struct packed {
    rp_uop_hdr_t                 hdr;
    logic                        write;      // scratchpad to memory
    logic [RP_ADDR_W-1:0]        addr;       // memory image of the limb
    logic [RP_ROW_W-1:0]         row;        // first scratchpad row of the limb
    logic [RP_LOG_N_W-1:0]       log_n;
  } rp_dma_uop_t;

  typedef enum logic [1:0] {
    CSR_BASIS = 2'd0,   // read a parameter-set table into the constant stores
    CSR_CONV  = 2'd1,   // read a conversion table into the context's constant slot
    CSR_DIGIT = 2'd2    // read a digit's ModUp constants into the context's constant slot
  } rp_csr_op_e;

  // CSR_DIGIT reads a packed table of size + targets + size x targets words and
  // writes word w to slot index 64 + w (w < size), 128 + w - size (then
  // targets words) or 256 + w - size - targets, the layout of CSR_CONV.
  typedef struct packed {
    rp_uop_hdr_t                 hdr;
    rp_csr_op_e                  op;
    logic [RP_SET_W-1:0]         set;
    logic [RP_ADDR_W-1:0]        addr;       // parameter-set, conversion or digit table
    logic [RP_TBL_IDX_W-1:0]     words;      // CSR_CONV, CSR_DIGIT: words read from addr
    logic [RP_PRIME_W:0]         size;       // CSR_DIGIT: primes of the digit
    logic [RP_PRIME_W:0]         targets;    // CSR_DIGIT: primes it is extended to
    logic                        slot;       // CSR_CONV, CSR_DIGIT: constant slot of the context
  } rp_csr_uop_t;

  // Basis conversion. Sources and targets are consecutive limbs, one limb of
  // rows apart; prime indices count Q primes from 0, then P primes.
  typedef enum logic [3:0] {
    BOP_NOP    = 4'd0,   // no work; carries a wait for the micro-operations behind it
    BOP_EXT_QP = 4'd1,   // q_0 .. q_{l-1} to p_0 .. p_{k-1}, constants of the context's slot
    BOP_EXT_PQ = 4'd2,   // p_0 .. p_{k-1} to q_0 .. q_{l-1}, set constants
    BOP_LIFT   = 4'd3,   // exact centered lift of q_{l-1} to q_0 .. q_{l-2}, or to a target range
    BOP_TQ     = 4'd4,   // t/q scaling of q_0 .. q_{l-1} with aux p_j into p_0 .. p_{k-1}
    BOP_DIGIT  = 4'd5,   // ModUp of one key-switching digit, constants of the context's slot
    BOP_IP     = 4'd6,   // inner product of one limb with both key halves
    BOP_ILIFT  = 4'd7,   // integer lift of q_0 .. q_{l-1} to a_0 .. a_{k_a-1}, channel 2^e, slot 0
    BOP_IFLOOR = 4'd8,   // fast floor of q_0 .. q_{Q-1} with aux a_j into a_0 .. a_{k_a-1}, slot 0
    BOP_ISK    = 4'd9,   // Shenoy-Kumaresan of B with aux m_sk into q_0 .. q_{Q-1}, channel m_sk, slot 1
    BOP_EXT    = 4'd10   // count primes from first to tgt_count primes from tgt_first, slot constants
  } rp_bconv_op_e;

  // BOP_DIGIT: sources q_first .. q_{first+count-1} at src_row; targets are the
  // other Q primes below l, then the P primes, written at dst_row + t limbs for
  // a target t below first and at dst_row + (t + count) limbs above it, so
  // dst_row is limb 0 of a raised digit held in natural limb order.
  // BOP_IP: one limb of prime index first; digit a of the group is read at
  // src_row + a src_step, its key words at slot (slot + a) mod window of the
  // windows at aux_row (half 0) and aux2_row (half 1); the sums go to dst_row
  // (half 0) and dst2_row (half 1), which also hold the partial sums of the
  // groups before when partial is set. count is the group's digit count.
  // BOP_ILIFT: level sources at src_row, a_count targets at dst_row.
  // BOP_IFLOOR: level (= q_count) sources at src_row, own limbs of the targets
  // from aux_row, a_count targets at dst_row.
  // BOP_ISK: a_count - 1 sources at src_row, the m_sk limb at aux_row,
  // level (= q_count) targets at dst_row.
  // BOP_LIFT: the source limb of prime index level - 1 at src_row. With
  // tgt_count 0 the targets are q_0 .. q_{l-2}, otherwise the prime indices
  // tgt_first .. tgt_first + tgt_count - 1, all below level - 1; target k is
  // written at dst_row + k limbs.
  // BOP_EXT: sources of prime index first .. first + count - 1 at src_row,
  // targets of prime index tgt_first .. tgt_first + tgt_count - 1 at dst_row,
  // exact extension with the constants of slot bit 0.
  // BOP_IP with pair: both halves in the window at aux_row, half h of digit a
  // at slot (slot + 2 a + h) mod window, and 2 count limb-digits credited.
  typedef struct packed {
    rp_uop_hdr_t                 hdr;
    rp_bconv_op_e                op;
    logic [RP_SET_W-1:0]         set;
    logic [RP_LOG_N_W-1:0]       log_n;
    logic [RP_PRIME_W:0]         level;      // l, Q primes taking part
    logic [RP_PRIME_W:0]         p_count;    // k, the set's P primes
    logic [RP_PRIME_W:0]         q_count;    // the set's Q primes (prime index of p_0)
    logic [RP_PRIME_W:0]         a_count;    // k_a, the set's auxiliary primes (index q_count + p_count on)
    logic [5:0]                  lift_e;     // BOP_ILIFT: channel modulus 2^lift_e
    logic [RP_PRIME_W:0]         first;      // BOP_DIGIT: first prime; BOP_IP: prime of the limb
    logic [RP_PRIME_W:0]         count;      // BOP_DIGIT: primes of the digit; BOP_IP: digits
    logic                        partial;    // BOP_IP: add the sums at dst_row and dst2_row
    logic                        pair;       // BOP_IP: both key halves in one window
    logic [RP_PRIME_W:0]         tgt_first;  // BOP_EXT, BOP_LIFT: prime index of the first target
    logic [RP_PRIME_W:0]         tgt_count;  // BOP_EXT, BOP_LIFT: targets
    logic [7:0]                  window;     // BOP_IP: key window, limb-digits
    logic [7:0]                  slot;       // BOP_IP: window slot of the group's first digit;
                                             // BOP_DIGIT: constant slot of the context in bit 0
    logic [RP_ROW_W-1:0]         src_row;    // first source limb
    logic [RP_ROW_W-1:0]         src_step;   // BOP_IP: rows from one digit's limb to the next
    logic [RP_ROW_W-1:0]         aux_row;    // BOP_TQ: first P limb of the input; BOP_IP: window 0
    logic [RP_ROW_W-1:0]         aux2_row;   // BOP_IP: window 1
    logic [RP_ROW_W-1:0]         dst_row;    // first target limb
    logic [RP_ROW_W-1:0]         dst2_row;   // BOP_IP: sums of half 1
  } rp_bconv_uop_t;

  // Key stream of one key half into its window. Limb-digits are taken group by
  // group; inside a group limb by limb (P primes, then Q primes 0 to l - 1) and
  // digit by digit, and the n-th goes to slot n mod window at window_row. Key
  // limb m counts the key's Q primes 0 to L - 1 and then its P primes.
  typedef struct packed {
    rp_uop_hdr_t                 hdr;
    logic [RP_SET_W-1:0]         set;
    logic [RP_LOG_N_W-1:0]       log_n;
    logic [RP_ADDR_W-1:0]        addr;        // streamed half: digit 0, key limb 0
    logic [31:0]                 digit_bytes; // streamed half: bytes of one digit, (L + k) N word bytes
    logic [255:0]                seed;        // regenerated half
    logic [RP_PRIME_W:0]         level;       // l, Q limbs taken
    logic [RP_PRIME_W:0]         key_level;   // L, Q limbs of each key digit
    logic [RP_PRIME_W:0]         q_count;     // the set's Q primes (prime index of p_0)
    logic [RP_PRIME_W:0]         p_count;     // k
    logic [RP_PRIME_W:0]         digits;      // d, digits that start below l
    logic [RP_PRIME_W:0]         group;       // digits per group, the last group may have fewer
    logic [7:0]                  window;      // slots of one limb each
    logic [RP_ROW_W-1:0]         window_row;  // first row of slot 0
  } rp_stream_uop_t;

  // Window space freed by an inner product: count limb-digits of each half
  typedef struct packed {
    logic                valid;
    logic [RP_CTX_W-1:0] ctx;
    logic [RP_PRIME_W:0] count;
  } rp_credit_t;

  // Automorphism of one evaluation-domain limb: destination position p takes
  // source position brv(k brv(p) + (k - 1) / 2 mod N)
  typedef struct packed {
    rp_uop_hdr_t                 hdr;
    logic [RP_LOG_N_W-1:0]       log_n;
    logic [16:0]                 k;          // odd, below 2N
    logic [RP_ROW_W-1:0]         src_row;
    logic [RP_ROW_W-1:0]         dst_row;
  } rp_auto_uop_t;

  // completion event of one micro-operation
  typedef struct packed {
    logic                valid;
    logic [RP_CTX_W-1:0] ctx;
  } rp_done_t;

  typedef enum logic [2:0] {
    ERR_NONE   = 3'd0,
    ERR_MEM    = 3'd1,   // AXI SLVERR or DECERR
    ERR_ECC    = 3'd2,   // uncorrectable scratchpad word
    ERR_INV    = 3'd3,   // malformed table or record
    ERR_POISON = 3'd4,   // poisoned packet or FAILED peer
    ERR_LINK   = 3'd5    // link down, or a packet that does not match its command
  } rp_err_code_e;

  typedef struct packed {
    logic                valid;
    logic [RP_CTX_W-1:0] ctx;
    rp_err_code_e        code;
  } rp_err_t;

  // ---------------------------------------------------------------------------
  // Memory client channels inside rp_dma
  // ---------------------------------------------------------------------------

  // read of 1 to 16 beats; data returns in order
  typedef struct packed {
    logic                 valid;
    logic [RP_ADDR_W-1:0] addr;
    logic [4:0]           beats;
    logic                 data_ready;
  } rp_mrd_req_t;

  typedef struct packed {
    logic                     ready;
    logic                     data_valid;
    logic [RP_AXI_DATA_W-1:0] data;
    logic                     last;
    logic                     err;
  } rp_mrd_rsp_t;

  // single-beat write with byte strobes; responses return in order
  typedef struct packed {
    logic                     valid;
    logic [RP_ADDR_W-1:0]     addr;
    logic [RP_AXI_DATA_W-1:0] data;
    logic [RP_AXI_STRB_W-1:0] strb;
  } rp_mwr_req_t;

  typedef struct packed {
    logic ready;
    logic done;
    logic err;
  } rp_mwr_rsp_t;

  // ---------------------------------------------------------------------------
  // Tile link
  // ---------------------------------------------------------------------------

  localparam int unsigned RP_TILE_W      = 6;    // tile index
  localparam int unsigned RP_TILES_W     = 7;    // tile count, 1 to 64
  localparam int unsigned RP_PSEQ_W      = 16;   // partition sequence number
  localparam int unsigned RP_XCHG        = 64;   // exchanges of one command
  localparam int unsigned RP_XCHG_W      = 6;
  localparam int unsigned RP_FLIT_W      = 512;

  typedef enum logic [1:0] {
    LINK_NONE  = 2'd0,
    LINK_READY = 2'd1,
    LINK_DATA  = 2'd2
  } rp_link_kind_e;

  // header flit, bits [79:0]; bits [511:80] are 0
  typedef struct packed {
    logic [15:0]           index;    // DATA: packet index inside the exchange
    logic [15:0]           tag;      // descriptor tag
    logic [RP_PSEQ_W-1:0]  seq;      // partition sequence number n
    logic [3:0]            reserved;
    logic [RP_XCHG_W-1:0]  xchg;     // DATA: exchange x
    logic [4:0]            flits;    // data flits that follow
    logic                  reserved_16;
    logic                  poison;   // DATA: no data, poisoned
    logic                  bcast;    // every tile but the source
    logic [RP_TILE_W-1:0]  dst;
    logic [RP_TILE_W-1:0]  src;
    rp_link_kind_e         kind;
  } rp_link_hdr_t;

  typedef struct packed {
    logic                 up;        // sender enabled and out of reset
    logic                 valid;
    logic [RP_FLIT_W-1:0] data;
  } rp_link_flit_t;

  typedef struct packed {
    logic [RP_TILE_W-1:0]  tile;      // own index
    logic [RP_TILES_W-1:0] tiles;     // tiles on the ring, 1 leaves the link unused
    logic                  enable;    // LINK_CTRL.ENABLE
    logic [RP_PSEQ_W-1:0]  seq_base;  // n of the first command after enable
    logic                  halt_at_en;
    logic [31:0]           halt_at;   // fetch stops ahead of this descriptor count
  } rp_link_cfg_t;

  typedef struct packed {
    logic up;                         // enabled and the upstream tile up
    logic down;                       // went down since enable: one-cycle pulse
    logic protocol;                   // packet with no or another command: pulse
    logic busy;                       // a flit leaves this cycle
  } rp_link_status_t;

  // Context of a command that exchanges, opened as it issues, in issue order
  typedef struct packed {
    logic                 valid;
    logic [RP_CTX_W-1:0]  ctx;
    logic [RP_PSEQ_W-1:0] seq;
    logic [15:0]          tag;
    logic                 failed;     // this tile cannot run the command
    logic [RP_XCHG_W:0]   xchgs;      // exchanges of the command, 1 to 64
    logic [RP_XCHG-1:0]   expect_mask; // exchanges this tile receives
    logic [RP_ROW_W-1:0]  base_row;   // row of packet 0 of exchange 0
    logic [RP_ROW_W-1:0]  xchg_rows;  // packets of one exchange, one row each
  } rp_link_open_t;

  // Send of packets first .. first + packets - 1 of exchange xchg, one row
  // each from src_row on; the receiver writes packet i of exchange x at
  // base_row + x xchg_rows + i of its own context
  typedef struct packed {
    rp_uop_hdr_t           hdr;
    logic [RP_XCHG_W-1:0]  xchg;
    logic [RP_TILE_W-1:0]  dst;
    logic                  bcast;
    logic [15:0]           first;
    logic [15:0]           packets;
    logic [RP_ROW_W-1:0]   src_row;
  } rp_link_uop_t;

  // ---------------------------------------------------------------------------
  // rp_csr and rp_cmd
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                 enable;
    logic                 halt;
    logic                 resume;       // one-cycle pulse
    logic [RP_ADDR_W-1:0] cmd_base;
    logic [4:0]           cmd_log_size;
    logic [31:0]          cmd_prod;
    logic [RP_ADDR_W-1:0] cpl_base;
  } rp_ring_cfg_t;

  typedef struct packed {
    logic [31:0]               retired;          // commands retired since reset
    logic                      retire_pulse;     // one command retired this cycle
    logic                      retire_error;     // and its status was not OK
    logic                      fetch_error;      // issue stopped on a descriptor read error
    logic [31:0]               fetch_err_index;
    logic                      idle;             // halted, drained, nothing outstanding
    logic                      drained;          // ring empty and no context in flight
    logic [RP_CTX_COUNT_W-1:0] in_flight;
  } rp_cmd_status_t;

  typedef struct packed {
    logic              arm_single;
    logic              arm_double;
    logic [7:0]        bank;
  } rp_ecc_inject_t;

  typedef struct packed {
    logic lane_busy;     // lanes issued an operation
    logic lane_bfly;     // lanes issued butterflies on every lane
    logic ntt_busy;
    logic ew_busy;
    logic dma_ct_busy;
    logic dma_key_busy;
    logic bconv_busy;
    logic auto_busy;
    logic prng_busy;
    logic link_busy;
    logic ecc_corr;
    logic ecc_uncorr;
  } rp_perf_t;

  // ---------------------------------------------------------------------------
  // Default bus types of rp_top
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [RP_AXI_ID_W-1:0] id;
    logic [RP_ADDR_W-1:0]   addr;
    logic [7:0]             len;
    logic [2:0]             size;
    logic [1:0]             burst;
    logic [3:0]             cache;
    logic [2:0]             prot;
  } rp_axi_ax_t;

  typedef struct packed {
    logic [RP_AXI_DATA_W-1:0] data;
    logic [RP_AXI_STRB_W-1:0] strb;
    logic                     last;
  } rp_axi_w_t;

  typedef struct packed {
    logic [RP_AXI_ID_W-1:0] id;
    logic [1:0]             resp;
  } rp_axi_b_t;

  typedef struct packed {
    logic [RP_AXI_ID_W-1:0]   id;
    logic [RP_AXI_DATA_W-1:0] data;
    logic [1:0]               resp;
    logic                     last;
  } rp_axi_r_t;

  typedef struct packed {
    rp_axi_ax_t aw;
    logic       aw_valid;
    rp_axi_w_t  w;
    logic       w_valid;
    logic       b_ready;
    rp_axi_ax_t ar;
    logic       ar_valid;
    logic       r_ready;
  } rp_axi_req_t;

  typedef struct packed {
    logic      aw_ready;
    logic      w_ready;
    rp_axi_b_t b;
    logic      b_valid;
    logic      ar_ready;
    rp_axi_r_t r;
    logic      r_valid;
  } rp_axi_rsp_t;

  typedef struct packed {
    logic [RP_LITE_ADDR_W-1:0] aw_addr;
    logic [2:0]                aw_prot;
    logic                      aw_valid;
    logic [RP_LITE_DATA_W-1:0] w_data;
    logic [3:0]                w_strb;
    logic                      w_valid;
    logic                      b_ready;
    logic [RP_LITE_ADDR_W-1:0] ar_addr;
    logic [2:0]                ar_prot;
    logic                      ar_valid;
    logic                      r_ready;
  } rp_axil_req_t;

  typedef struct packed {
    logic                      aw_ready;
    logic                      w_ready;
    logic [1:0]                b_resp;
    logic                      b_valid;
    logic                      ar_ready;
    logic [RP_LITE_DATA_W-1:0] r_data;
    logic [1:0]                r_resp;
    logic                      r_valid;
  } rp_axil_rsp_t;

endpackage

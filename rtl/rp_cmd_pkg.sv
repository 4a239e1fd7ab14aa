// =============================================================================
// rp_cmd_pkg.sv : command unit internal types
// =============================================================================

package rp_cmd_pkg;

  import rp_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned RP_CMD_AHEAD = 16;  // descriptors fetched ahead of RETIRED
  localparam int unsigned RP_CMD_DESC_W = 320;  // descriptor words 0 to 4 are kept
  localparam int unsigned RP_CMD_SPAN_W = 22;  // row ranges, wide enough for any table value
  localparam int unsigned RP_CMD_REGION_W = 32;  // end of a raised region before its REGION check
  localparam int unsigned RP_CMD_LIMB_W = 9;  // level plus extension primes before the checks
  localparam int unsigned RP_CMD_LEVEL_W = 8;  // level field
  localparam int unsigned RP_CMD_COUNT_W = 11;  // polynomials times limbs
  localparam int unsigned RP_CMD_IMAGE_W = RP_CMD_COUNT_W + 16 + 3;  // image size bits, N = 2^16, 8-byte words
  localparam int unsigned RP_CMD_SETS = 1 << RP_SET_W;
  localparam int unsigned RP_CMD_CPL_MAX = 16;  // completion writes awaiting their response
  localparam int unsigned RP_CMD_RETIRE_W = $clog2(RP_CMD_AHEAD);  // retirement queue slot
  localparam int unsigned RP_CMD_UNIT_SLOTS = 1 << $bits(rp_unit_e);  // every value of a unit field

  // ---------------------------------------------------------------------------
  // Handle table entry
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [RP_SET_W-1:0]       set;
    logic [RP_CMD_LEVEL_W-1:0] level;
    rp_ext_e                   ext;
    logic                      eval;
    logic [1:0]                polys;
    logic [RP_ROW_W-1:0]       base;
    logic                      raised;    // raised handle of a hoist, one poison bit
    logic [7:0]                dnum;      // raised: descriptor dnum, sizes the region
    logic [RP_CMD_LEVEL_W-1:0] alpha;     // raised: written as the hoist frees its context
  } rp_cmd_meta_t;

  typedef struct packed {
    logic                   valid;
    logic [RP_HANDLE_W-1:0] handle;
    logic [2:0]             set_mask;
    logic [2:0]             clear_mask;
  } rp_cmd_poison_t;

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------

  // Geometry of an operand or of a region a command creates
  typedef struct packed {
    logic                          resident;
    rp_cmd_meta_t                  meta;
    logic [7:0]                    q_count;
    logic [7:0]                    p_count;
    logic [7:0]                    a_count;
    logic [7:0]                    ext_prime;  // prime index of the first extension limb
    logic [RP_LOG_N_W-1:0]         log_n;
    logic [RP_CMD_LIMB_W-1:0]      limbs;
    logic [3:0]                    log_rows;
    logic [RP_CMD_SPAN_W-1:0]      span;      // rows of one polynomial
    logic [3:0][RP_CMD_SPAN_W-1:0] offset;    // base + k polynomials
    logic [RP_CMD_COUNT_W-1:0]     count;     // polynomials times limbs
    logic [RP_CMD_IMAGE_W-1:0]     bytes;     // memory image
    logic                          part;       // partitioned set: checks on the largest shares
    logic [RP_CMD_LEVEL_W-1:0]     own_q;      // own Q limbs below the level
    logic [RP_CMD_LIMB_W-1:0]      own_limbs;  // limbs this tile holds, L_t
    logic [RP_CMD_LEVEL_W-1:0]     first_prime;
    logic [RP_CMD_LEVEL_W-1:0]     own_count;  // Q primes of the tile's share
    logic [RP_CMD_SPAN_W-1:0]      own_span;
    logic [3:0][RP_CMD_SPAN_W-1:0] own_offset;
  } rp_cmd_geom_t;

  // opcode classes and descriptor flags of the held command
  typedef struct packed {
    logic basis;
    logic load;
    logic store;
    logic transform;
    logic forward;
    logic elementwise;
    logic multiply;
    logic mac;
    logic keyswitch;
    logic convert;
    logic modup;
    logic moddown;
    logic rescale;
    logic tqscale;
    logic integer_form;
    logic fence;
    logic hoist;
    logic hrot;
    logic defined;
    logic has_destination;
    logic in_place;
    logic select_a;
    logic select_b;
    logic select_d;
  } rp_cmd_class_t;

  // ---------------------------------------------------------------------------
  // Scoreboard footprint
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                   valid;
    logic [RP_HANDLE_W-1:0] handle;
  } rp_cmd_href_t;

  // rows [first, last) of the scratchpad
  typedef struct packed {
    logic                     valid;
    logic [RP_CMD_SPAN_W-1:0] first;
    logic [RP_CMD_SPAN_W-1:0] last;
  } rp_cmd_rows_t;

  // transform: checked, source not poisoned, runs on the transform engine
  typedef struct packed {
    logic                   fence;
    logic                   basis;
    logic                   transform;
    logic [RP_CMD_SETS-1:0] sets;
    rp_cmd_href_t           read_a;
    rp_cmd_href_t           read_b;
    rp_cmd_href_t           write_d;
    rp_cmd_href_t           write_s;
    rp_cmd_rows_t           rows_write;
    rp_cmd_rows_t           rows_scratch;
    rp_cmd_rows_t           rows_a;
    rp_cmd_rows_t           rows_b;
    logic                   mem_read;
    logic                   mem_write;
    logic [RP_ADDR_W-1:0]   mem_first;
    logic [RP_ADDR_W:0]     mem_last;
  } rp_cmd_fp_t;

  // ---------------------------------------------------------------------------
  // Expansion job
  // ---------------------------------------------------------------------------

  // Operand order of the row origins and strides
  localparam int unsigned OPD_A = 0;
  localparam int unsigned OPD_B = 1;
  localparam int unsigned OPD_C = 2;
  localparam int unsigned OPD_D = 3;

  // basis conversion programs
  typedef enum logic [2:0] {
    PROG_NONE     = 3'd0,
    PROG_MODUP    = 3'd1,
    PROG_MODDOWN  = 3'd2,
    PROG_RESCALE  = 3'd3,
    PROG_TQSCALE  = 3'd4,
    PROG_KSW      = 3'd5,  // ksw, auto, hoist and hrot, rp_cmd_ksw
    PROG_IMODUP   = 3'd6,  // modup int
    PROG_ITQSCALE = 3'd7   // tqscale int
  } rp_cmd_prog_e;

  // A conversion or key-switching job keeps src_a at OPD_A, the scratch
  // region at OPD_B and dst at OPD_D, each with its polynomial span as stride.
  typedef struct packed {
    logic [RP_CTX_W-1:0]                 ctx;
    rp_unit_e                            unit;
    rp_cmd_prog_e                        prog;
    logic                                eval;
    rp_lane_op_e                         op;
    logic                                write;
    logic [RP_SET_W-1:0]                 set;
    logic [RP_LOG_N_W-1:0]               log_n;
    logic [RP_ADDR_W-1:0]                addr;
    logic [RP_ADDR_W-RP_CMD_IMAGE_W-1:0] addr_high_inc;  // upper address bits plus one
    logic [4:0]                          addr_shift;
    logic [1:0]                          polys;
    logic [RP_CMD_LEVEL_W-1:0]           limbs;
    logic [RP_CMD_LEVEL_W-1:0]           level;
    logic [RP_CMD_LEVEL_W-1:0]           q_count;
    logic [RP_CMD_LEVEL_W-1:0]           p_count;
    logic [RP_CMD_LEVEL_W-1:0]           a_count;
    logic [RP_CMD_LEVEL_W-1:0]           ext_prime;     // prime index of limb level
    logic [5:0]                          lift_e;        // PROG_IMODUP: channel 2^lift_e
    logic [RP_CMD_LEVEL_W-1:0]           drop;          // PROG_RESCALE: primes dropped, 1 up
    logic [3:0]                          log_rows;
    logic [RP_ROW_W-1:0]                 row_step;
    logic [3:0][RP_ROW_W-1:0]            origin;
    logic [3:0][RP_ROW_W-1:0]            stride;
    logic                                use_b;
    logic                                use_c;
    logic                                automorphism;  // auto: permute before key switching
    logic [16:0]                         auto_k;
    logic [7:0]                          dnum;
    logic [7:0]                          group;
    logic [7:0]                          window;
    logic                                hoist;         // PROG_KSW: raise the digits into dst
    logic                                hrot;          // PROG_KSW: key switching from src_b, raised
    logic [RP_CMD_LEVEL_W-1:0]           raised_alpha;  // hrot: alpha of src_b (dnum holds its dnum)
    logic [7:0]                          tprimes;       // ksw, auto: T primes r' of a decomposed key, 0 hybrid
    logic [RP_CMD_LEVEL_W-1:0]           first_prime;   // prime index of limb 0
    logic                                part;          // PROG_RESCALE: partitioned set, exchanges
    logic [RP_CMD_LEVEL_W-1:0]           own_first;     // PROG_RESCALE: first own Q prime
    logic [RP_CMD_LEVEL_W-1:0]           own_count;     // PROG_RESCALE: own Q primes
    logic [RP_CMD_LEVEL_W-1:0]           share_level;   // PROG_RESCALE: l' = min(l, largest Q share)
    logic [RP_ROW_W-1:0]                 receive_row;   // PROG_RESCALE: packet 0 of exchange 0
  } rp_cmd_job_t;

  // hoist: digit count and alpha of the raised handle, reported once its record passes
  typedef struct packed {
    logic                      valid;
    logic [RP_CTX_W-1:0]       ctx;
    logic [RP_CMD_LEVEL_W-1:0] alpha;
  } rp_cmd_raised_t;

  // alpha of a raised handle, written as its hoist frees its context
  typedef struct packed {
    logic                      valid;
    logic [RP_HANDLE_W-1:0]    handle;
    logic [RP_CMD_LEVEL_W-1:0] alpha;
  } rp_cmd_alpha_t;

  // The walked job queues keep only the fields that their walker reads.

  // load or store, operand A only
  typedef struct packed {
    logic [RP_CTX_W-1:0]                 ctx;
    rp_unit_e                            unit;
    logic                                write;
    logic [RP_LOG_N_W-1:0]               log_n;
    logic [RP_ADDR_W-1:0]                addr;
    logic [RP_ADDR_W-RP_CMD_IMAGE_W-1:0] addr_high_inc;
    logic [4:0]                          addr_shift;
    logic [1:0]                          polys;
    logic [RP_CMD_LEVEL_W-1:0]           limbs;
    logic [RP_ROW_W-1:0]                 row_step;
    logic [RP_ROW_W-1:0]                 origin;
    logic [RP_ROW_W-1:0]                 stride;
  } rp_cmd_row_job_t;

  // transform or element-wise command
  typedef struct packed {
    logic [RP_CTX_W-1:0]       ctx;
    rp_unit_e                  unit;
    rp_lane_op_e               op;
    logic [RP_SET_W-1:0]       set;
    logic [RP_LOG_N_W-1:0]     log_n;
    logic [1:0]                polys;
    logic [RP_CMD_LEVEL_W-1:0] limbs;
    logic [RP_CMD_LEVEL_W-1:0] level;
    logic [RP_CMD_LEVEL_W-1:0] ext_prime;
    logic [RP_CMD_LEVEL_W-1:0] first_prime;
    logic [RP_ROW_W-1:0]       row_step;
    logic [3:0][RP_ROW_W-1:0]  origin;
    logic [3:0][RP_ROW_W-1:0]  stride;
    logic                      use_b;
    logic                      use_c;
  } rp_cmd_lane_job_t;

  // ---------------------------------------------------------------------------
  // Key switching: key record and the values of its program
  // ---------------------------------------------------------------------------

  // steps of the key-switching sequencer
  typedef enum logic [4:0] {
    KSW_IDLE,
    KSW_SETUP,
    KSW_KEY,       // DMA_KEY stream
    KSW_PRNG,      // PRNG stream
    KSW_AUTO_NTT,  // auto, coefficient input: transform of one limb into X
    KSW_AUTO,      // permutation of one limb into Y
    KSW_INTT,      // inverse transform of x into X
    KSW_GROUP,     // group set-up, no micro-operation
    KSW_CSR,       // digit constants
    KSW_DNOP,      // wait for the digit constants
    KSW_DIGIT,     // ModUp of one digit
    KSW_COPY,      // evaluation input: copy of one limb of x into its own raised digit
    KSW_LIMB,      // transform of one limb of one raised digit (from x for an own limb of a coefficient input)
    KSW_KNOP,      // wait for the streamed key words
    KSW_PNOP,      // wait for the regenerated key words
    KSW_IP,        // inner product of one limb
    KSW_ZINTT,     // P accumulators to the coefficient domain
    KSW_EXT,       // moddown extension of one half
    KSW_FIX,       // dst or accumulators into the domain of the fused step
    KSW_FUSED,     // (A - dst) P^-1, plus the input polynomial
    KSW_OUT,       // auto, coefficient input: dst back to the coefficient domain
    KSW_RING,      // hrot: permutation of one raised limb into its ring half
    KSW_RAISE,     // hoist: transform of one raised limb, digit by digit
    KSW_RNTT,      // decomposed key, first key group: transform of one digit's T limb in R
    KSW_PAIR,      // decomposed key: inner product of one T limb of a key group, both halves
    KSW_TINTT,     // decomposed key: one T limb of an accumulator back to the coefficient domain
    KSW_GCSR,      // decomposed key: constants of a key group
    KSW_GNOP,      // decomposed key: wait for the group constants
    KSW_GEXT,      // decomposed key: extension of one half from T to the group's primes
    KSW_ENTT       // decomposed key, evaluation input: transform of one Q limb of the sums
  } rp_cmd_ksw_step_e;

  // Loop registers of the key-switching sequencer that its micro-operations read
  typedef struct packed {
    rp_cmd_ksw_step_e          step;
    logic [1:0]                outer;         // polynomial p or half h
    logic [RP_CMD_LEVEL_W-1:0] inner;         // limb
    logic [RP_ROW_W-1:0]       inner_rows;
    logic [RP_EVT_W-1:0]       lane_count;    // events emitted by the command
    logic [RP_EVT_W-1:0]       bconv_count;
    logic [RP_EVT_W-1:0]       auto_count;
    logic [RP_EVT_W-1:0]       csr_count;
    logic [RP_EVT_W-1:0]       key_count;     // limb-digits before this position
    logic [RP_EVT_W-1:0]       key_next;      // limb-digits up to the end of this position
    logic [7:0]                slot;
    logic [RP_CMD_LEVEL_W-1:0] digit_first;
    logic [RP_CMD_LEVEL_W-1:0] digit_size;
    logic                      digit_final;
    logic [RP_ROW_W-1:0]       digit_src;
    logic [RP_ADDR_W-1:0]      table_addr;
    logic [RP_EVT_W-1:0]       digit_done;    // bconv count of the BOP_DIGIT two before
    logic                      digit_any;
    logic                      digit_slot;    // constant slot of the digit
    logic [RP_CMD_LEVEL_W-1:0] group_size;
    logic                      group_first;   // the first group of the command
    logic [RP_ROW_W-1:0]       member_rows;
    logic [RP_EVT_W-1:0]       member_wait;
    logic                      member_in_digit;
    logic [RP_CMD_LEVEL_W-1:0] copy_prime;    // KSW_COPY: limb of x
    logic [RP_ROW_W-1:0]       copy_src;
    logic [RP_ROW_W-1:0]       copy_dst;
    logic [RP_EVT_W-1:0]       copy_wait;     // bconv count of the digit's BOP_DIGIT
    logic [RP_CMD_LEVEL_W-1:0] prime;
    logic [RP_ROW_W-1:0]       limb_rows;
    logic [RP_ROW_W-1:0]       ring_dst;      // KSW_RING: slot of the member in its ring half
    logic                      ring_reused;   // the half was read by an earlier BOP_IP
    logic [RP_EVT_W-1:0]       ring_reader;   // bconv count of that BOP_IP
    logic [RP_ROW_W-1:0]       ip_src;        // first raised limb of the position
    logic [RP_ROW_W-1:0]       ip_step;       // rows from one digit's limb to the next
    logic [RP_EVT_W-1:0]       ip_p_last;     // BOP_IP of position k - 1, last group
    logic [RP_EVT_W-1:0]       ip_wait;       // BOP_IP of Q limb i, last group
    logic [1:0][RP_EVT_W-1:0]  zintt_done;
    logic [1:0][RP_EVT_W-1:0]  ext_done;
  } rp_cmd_ksw_loop_t;

  typedef struct packed {
    logic [RP_ADDR_W-1:0]      stream_addr;   // streamed half, digit 0
    logic [255:0]              seed;          // regenerated half
    logic [RP_CMD_LEVEL_W-1:0] key_level;     // L
    logic [RP_CMD_LEVEL_W-1:0] digits;        // d, digits that start below l
    logic [RP_CMD_LEVEL_W-1:0] group;         // g' = min(g, d); d for hoist
    logic [RP_CMD_LEVEL_W-1:0] limbs;         // l + k
    logic                      moddown_late;  // the moddown pass follows position k + 1, not k
    logic [RP_EVT_W-1:0]       events;        // d (l + k), events of each key stream
    logic [31:0]               digit_bytes;   // (L + k) N word bytes
    logic [RP_ADDR_W-1:0]      table_addr;    // digit-constant entry of level l
    logic [31:0]               table_stride;  // bytes of one digit block
    logic [RP_TBL_IDX_W-1:0]   words_full;    // words of a digit of alpha primes
    logic [RP_TBL_IDX_W-1:0]   words_last;    // words of the last digit
    logic [RP_CMD_LEVEL_W-1:0] alpha;
    logic [RP_EVT_W-1:0]       intt_base;     // lane events before the inverse transforms of x
    logic                      eval_flow;     // inner products and ModDown run on evaluation-domain halves
    logic                      others;        // hrot: permute the other polynomials into Y
    logic                      ring;          // hrot: permute the raised limbs through the ring
    logic                      out;           // dst back to the coefficient domain at the end
    logic [RP_ROW_W-1:0]       limb_rows;     // rows per limb
    logic [RP_ROW_W-1:0]       level_rows;    // l limbs
    logic [RP_ROW_W-1:0]       p_rows;        // k limbs
    logic [RP_ROW_W-1:0]       raised_rows;   // l + k limbs
    logic [RP_ROW_W-1:0]       alpha_rows;    // alpha limbs
    logic [RP_ROW_W-1:0]       group_rows;    // g (l + k) limbs; hrot: g' (l + k), one group of r
    logic [RP_ROW_W-1:0]       ring_rows;     // hrot: g limbs, one ring half
    logic [RP_ROW_W-1:0]       others_rows;   // (c - 1) l limbs
    logic [RP_ROW_W-1:0]       row_x;         // scratch regions
    logic [RP_ROW_W-1:0]       row_r;         // R; hoist: r; hrot: the ring
    logic [RP_ROW_W-1:0]       row_a;
    logic [RP_ROW_W-1:0]       row_w;
    logic [RP_ROW_W-1:0]       row_w2;
    logic [RP_ROW_W-1:0]       row_z;
    logic [RP_ROW_W-1:0]       row_y;
    logic [RP_ROW_W-1:0]       row_s;         // input polynomial 0
    logic [RP_ROW_W-1:0]       row_last;      // input polynomial c - 1

    // decomposed key; row_r is R, row_a AT, row_w W and row_z E
    logic                      klss;
    logic [RP_CMD_LEVEL_W-1:0] tprimes;       // r'
    logic [RP_CMD_LEVEL_W-1:0] beta;          // primes per key group
    logic [RP_CMD_LEVEL_W-1:0] p_groups;      // kp = ceil(k / beta)
    logic [RP_CMD_LEVEL_W-1:0] groups;        // kp + ceil(l / beta), the active key groups
    logic [RP_CMD_LEVEL_W-1:0] last_p;        // primes of the last P group
    logic [RP_CMD_LEVEL_W-1:0] last_q;        // primes of the last Q group at level l
    logic [RP_CMD_LEVEL_W-1:0] stream_level;  // ceil(l / beta) r', Q positions of the stream
    logic [RP_CMD_LEVEL_W-1:0] stream_key;    // ceil(L / beta) r', Q positions of the image
    logic [RP_CMD_LEVEL_W-1:0] stream_p;      // kp r', P positions
    logic [RP_ADDR_W-1:0]      group_table;   // group-constant entry of level l
    logic [31:0]               group_stride;  // bytes of one group block
    logic [RP_TBL_IDX_W-1:0]   group_words;   // words of a group of beta primes
    logic [RP_TBL_IDX_W-1:0]   group_words_p; // words of the last P group
    logic [RP_TBL_IDX_W-1:0]   group_words_q; // words of the last Q group
    logic [RP_EVT_W-1:0]       block_gap;     // 2 r' + 3, conversion events between Q group blocks
    logic [RP_ROW_W-1:0]       t_rows;        // r' limbs
    logic [RP_ROW_W-1:0]       beta_rows;     // beta limbs
  } rp_cmd_ksw_par_t;

  // Loop registers of a decomposed key's key groups, conversion blocks and sums
  typedef struct packed {
    logic [RP_ROW_W-1:0]       digit_dst;     // R + j r' limbs
    logic [RP_ROW_W-1:0]       rntt_rows;     // T limb t of digit a in R
    logic [RP_EVT_W-1:0]       rntt_wait;     // bconv count of the BOP_EXT of digit a
    logic [RP_CMD_LEVEL_W-1:0] t;             // T limb of the position
    logic [RP_ROW_W-1:0]       t_rows;        // t limbs
    logic [RP_ROW_W-1:0]       at_rows;       // AT buffer of the position's group, half 0
    rp_unit_e                  ip_wait_unit;
    logic [RP_EVT_W-1:0]       ip_wait_count;
    logic [RP_ROW_W-1:0]       block_at;      // AT buffer of the block's group, half 0
    logic [RP_EVT_W-1:0]       block_ip;      // bconv count of the group's last BOP_IP
    logic [RP_CMD_LEVEL_W-1:0] block_first;   // prime index of the group's first prime
    logic [RP_CMD_LEVEL_W-1:0] block_targets; // primes of the group at level l
    logic [RP_ROW_W-1:0]       block_e_rows;  // limb of the first prime in a half of E
    logic [RP_ADDR_W-1:0]      block_addr;
    logic [RP_TBL_IDX_W-1:0]   block_words;
    logic                      block_slot;    // constant slot, the CSR read count mod 2
    logic [1:0][RP_EVT_W-1:0]  block_ext;     // bconv counts of the latest block's BOP_EXT
    logic [RP_EVT_W-1:0]       sum_wait;      // bconv count of BOP_EXT h = 0 of the Q group of limb i
  } rp_cmd_klss_loop_t;

  // ---------------------------------------------------------------------------
  // Retirement record of a command
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [7:0]             opcode;
    logic [7:0]             dst;
    rp_status_e             status;
    rp_invalid_e            detail;
    logic [31:0]            start_cycle;
    logic                   runs;             // errors of the units decide the status
    logic [RP_HANDLE_W-1:0] poison_handle;
    logic [2:0]             poison_mask;
    logic                   clear_on_ok;
    logic                   poison_on_error;
    logic                   raises;           // hoist: alpha goes to the raised handle
  } rp_cmd_rec_t;

  // Handle update of a context, applied as it frees
  typedef struct packed {
    logic                   runs;
    logic [RP_HANDLE_W-1:0] handle;
    logic [2:0]             mask;
    logic                   clear_on_ok;
    logic                   poison_on_error;
    logic                   raises;
  } rp_cmd_update_t;

  // Outcome of a finished command, kept until it retires
  typedef struct packed {
    rp_err_code_e           error;
    rp_invalid_e            detail;
    logic                   tainted;
  } rp_cmd_outcome_t;

  // ---------------------------------------------------------------------------
  // Issue of one command
  // ---------------------------------------------------------------------------

  // link context of a command that exchanges, opened as it issues
  typedef struct packed {
    logic                     opens;
    logic                     failed;     // a polynomial it reads is poisoned on this tile
    logic [RP_XCHG_W:0]       xchgs;
    logic [RP_XCHG-1:0]       expect_mask;
    logic [RP_ROW_W-1:0]      base_row;
    logic [RP_ROW_W-1:0]      xchg_rows;
    logic [RP_PSEQ_W-1:0]     seq;
    logic [15:0]              tag;
  } rp_cmd_open_t;

  typedef struct packed {
    rp_cmd_fp_t             fp;
    rp_cmd_open_t           link;
    logic                   has_job;
    rp_cmd_job_t            job;
    rp_cmd_rec_t            rec;
    logic                   meta_write;
    logic [RP_HANDLE_W-1:0] meta_handle;
    rp_cmd_meta_t           meta;
    logic                   drop;         // the scratch handle becomes not resident
    logic [RP_HANDLE_W-1:0] drop_handle;
    rp_cmd_poison_t         poison;
  } rp_cmd_issue_t;

  // ---------------------------------------------------------------------------
  // Rescale
  // ---------------------------------------------------------------------------

  // Q primes that one rescale drops; the field value 0 drops one
  function automatic logic [RP_CMD_LEVEL_W-1:0] rp_drop_count(logic [7:0] drop);
    return (drop == '0) ? RP_CMD_LEVEL_W'(1) : RP_CMD_LEVEL_W'(drop);
  endfunction

endpackage

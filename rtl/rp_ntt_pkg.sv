// =============================================================================
// rp_ntt_pkg.sv : transform engine types and shape helpers
// =============================================================================

package rp_ntt_pkg;

  import rp_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned NTT_QUEUE = 16;  // micro-operations held
  localparam int unsigned NTT_QUEUE_W = 4;
  localparam int unsigned NTT_LOG_TILE = 5;  // scratchpad rows of a tile, log2
  localparam int unsigned NTT_TILE = 32;
  localparam int unsigned NTT_HALF_W = 6;  // half-row index within a tile
  localparam int unsigned NTT_LOG_GROUP = 3;  // limbs packed in one tile, log2 of the most
  localparam int unsigned NTT_TILES = 4;  // tile descriptors in flight
  localparam int unsigned NTT_TILE_W = 2;

  // queue pointer with a wrap bit
  typedef logic [NTT_QUEUE_W:0] ntt_qptr_t;

  // ---------------------------------------------------------------------------
  // Queue entry
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [RP_CTX_W-1:0]   ctx;
    logic                  skip;
    logic                  inv;
    logic [RP_SET_W-1:0]   set;
    logic [RP_PRIME_W-1:0] prime;
    logic [RP_LOG_N_W-1:0] log_n;
    logic [RP_ROW_W-1:0]   src;
    logic [RP_ROW_W-1:0]   dst;
  } ntt_entry_t;

  // ---------------------------------------------------------------------------
  // Tile descriptor
  // ---------------------------------------------------------------------------
  // A tile is up to NTT_TILE scratchpad rows of one pass: a slice of one limb,
  // or the whole pass of up to 2^NTT_LOG_GROUP consecutive limbs.

  typedef struct packed {
    logic                  row_pass;    // matrix rows, else columns
    logic                  inv;
    logic                  second;      // second pass, reads dst
    logic                  last;        // final tile of the second pass
    logic                  last_first;  // final tile of the first pass
    logic                  hazard;      // reads rows that the previous tile writes
    logic [RP_LOG_N_W-1:0] log_n;
    ntt_qptr_t             first;       // queue entry of the first limb
    logic [3:0]            count;       // limbs
    logic [7:0]            index;       // tile of the pass
  } ntt_tile_t;

  // ---------------------------------------------------------------------------
  // Shape of a transform
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [4:0] log_n;
    logic [4:0] log_n1;
    logic [4:0] log_n2;
    logic [4:0] log_rows;       // scratchpad rows of a limb
    logic [4:0] log_tile_rows;  // rows of one limb inside a tile
    logic [4:0] log_tiles;      // tiles of one pass
    logic [4:0] log_limbs;      // most limbs in a tile
    logic [4:0] log_w2;         // bank words of a matrix row
  } ntt_shape_t;

  // log_row: log2 of the coefficients of a scratchpad row, log_e: of a bank word
  function automatic ntt_shape_t ntt_shape(logic [4:0] log_n, logic [4:0] log_row,
                                           logic [4:0] log_e);
    ntt_shape_t shape;
    logic [4:0] half;
    logic [4:0] spare;
    half                = (log_n + 5'd1) >> 1;
    shape.log_n         = log_n;
    shape.log_n2        = (half > log_row) ? half : log_row;
    shape.log_n1        = log_n - shape.log_n2;
    shape.log_rows      = log_n - log_row;
    shape.log_tile_rows = (shape.log_rows < 5'(NTT_LOG_TILE)) ? shape.log_rows : 5'(NTT_LOG_TILE);
    shape.log_tiles     = shape.log_rows - shape.log_tile_rows;
    spare               = 5'(NTT_LOG_TILE) - shape.log_tile_rows;
    shape.log_limbs     = (spare < 5'(NTT_LOG_GROUP)) ? spare : 5'(NTT_LOG_GROUP);
    shape.log_w2        = shape.log_n2 - log_e;
    return shape;
  endfunction

  // twiddle multiplier: input registers, the Montgomery product, the final subtract
  localparam int unsigned TWF_MUL_LAT = 8;

  // queue entry a comes before b (both in flight)
  function automatic logic ntt_before(ntt_qptr_t a, ntt_qptr_t b);
    ntt_qptr_t diff;
    diff = b - a;
    return (diff != '0) && (diff <= ntt_qptr_t'(NTT_QUEUE));
  endfunction

endpackage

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

  // ---------------------------------------------------------------------------
  // Limb tables in the twiddle ring
  // ---------------------------------------------------------------------------
  // A limb table holds the column words, then one table per row tile, each
  // with the levels of the row pass in the order the row pass uses them. The
  // inverse puts the column words last. A row tile takes 2^(level - knee)
  // words of a level above the knee and one word of every other level, and
  // the levels below low share one copy of word 0.

  localparam int unsigned TWF_COUNT_W = 12;
  localparam int unsigned TWF_RING_ALIGN = 128;  // words of a table macro

  typedef struct packed {
    logic [4:0]             knee;
    logic [4:0]             low;
    logic                   copy;
    logic [4:0]             log_tiles;
    logic [TWF_COUNT_W-1:0] tile_words;
    logic [TWF_COUNT_W-1:0] col_words;
    logic [TWF_COUNT_W-1:0] row_words;
    logic [TWF_COUNT_W-1:0] limb_words;
  } twf_layout_t;

  typedef twf_layout_t [31:0] twf_layouts_t;

  /* verilator lint_off UNUSEDSIGNAL */  // each function reads a few fields of its structs

  function automatic logic [TWF_COUNT_W-1:0] twf_level_words(twf_layout_t layout,
                                                             logic [4:0] level);
    return (level > layout.knee) ? TWF_COUNT_W'(1) << (level - layout.knee) : TWF_COUNT_W'(1);
  endfunction

  function automatic twf_layout_t twf_layout(logic [4:0] log_n, logic [4:0] log_l,
                                             logic [4:0] log_row, logic [4:0] log_e);
    twf_layout_t layout;
    ntt_shape_t  shape;
    shape                = ntt_shape(log_n, log_row, log_e);
    layout.knee          = log_n + log_l - shape.log_tile_rows - log_row;
    layout.copy          = shape.log_n1 < log_l;
    layout.low           = layout.copy ? log_l : shape.log_n1;
    layout.log_tiles     = shape.log_tiles;
    layout.tile_words    = TWF_COUNT_W'(layout.copy);
    for (int unsigned level = 0; level < 32; level++) begin
      if ((5'(level) >= layout.low) && (5'(level) < log_n)) begin
        layout.tile_words += twf_level_words(layout, 5'(level));
      end
    end
    layout.col_words     = (shape.log_n1 > log_l) ? TWF_COUNT_W'(1) << (shape.log_n1 - log_l)
                                                  : TWF_COUNT_W'(1);
    layout.row_words     = layout.tile_words << shape.log_tiles;
    layout.limb_words    = layout.col_words + layout.row_words;
    return layout;
  endfunction

  function automatic twf_layouts_t twf_layouts(rp_cfg_t cfg);
    twf_layouts_t layouts = '0;
    for (int unsigned log_n = RP_LOG_N_MIN; log_n <= cfg.log_n_max; log_n++) begin
      layouts[log_n] = twf_layout(5'(log_n), 5'($clog2(cfg.lanes)), 5'($clog2(2 * cfg.lanes)),
                                  5'($clog2(RP_BANK_BITS / cfg.word_bits)));
    end
    return layouts;
  endfunction

  // The ring holds the largest limb table and the tables that the first tile
  // of the next group needs. That tile runs before the second pass that frees
  // the larger table, so a smaller ring could deadlock.
  function automatic int unsigned twf_ring(rp_cfg_t cfg);
    twf_layouts_t layouts;
    ntt_shape_t   shape;
    int unsigned  largest = 0;
    int unsigned  lead = 0;
    int unsigned  first;
    layouts = twf_layouts(cfg);
    for (int unsigned log_n = RP_LOG_N_MIN; log_n <= cfg.log_n_max; log_n++) begin
      shape = ntt_shape(5'(log_n), 5'($clog2(2 * cfg.lanes)),
                        5'($clog2(RP_BANK_BITS / cfg.word_bits)));
      if (shape.log_tiles == '0) begin
        first = (32'd1 << shape.log_limbs) * 32'(layouts[log_n].limb_words);
      end else if (layouts[log_n].tile_words > layouts[log_n].col_words) begin
        first = 32'(layouts[log_n].tile_words);
      end else begin
        first = 32'(layouts[log_n].col_words);
      end
      if (32'(layouts[log_n].limb_words) > largest) largest = 32'(layouts[log_n].limb_words);
      if (first > lead) lead = first;
    end
    return (largest + lead + TWF_RING_ALIGN - 1) / TWF_RING_ALIGN * TWF_RING_ALIGN;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // queue entry a comes before b (both in flight)
  function automatic logic ntt_before(ntt_qptr_t a, ntt_qptr_t b);
    ntt_qptr_t diff;
    diff = b - a;
    return (diff != '0) && (diff <= ntt_qptr_t'(NTT_QUEUE));
  endfunction

endpackage

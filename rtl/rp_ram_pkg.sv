// =============================================================================
// rp_ram_pkg.sv : RAM macro table form and macro choice
// =============================================================================

package rp_ram_pkg;

  // ---------------------------------------------------------------------------
  // Macro table
  // ---------------------------------------------------------------------------
  // Each wrapper lists its macros in a table of this form, area in um^2.
  // Entries past the kind count of a table are never read.

  localparam int unsigned RAM_KINDS_MAX = 8;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } ram_kind_t;

  typedef ram_kind_t ram_table_t[RAM_KINDS_MAX];

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------

  // arrays of at most this many bits stay in flip-flops
  localparam int unsigned RAM_FLOP_BITS = 4096;

  function automatic bit ram_in_flops(int unsigned depth, int unsigned width);
    return depth * width <= RAM_FLOP_BITS;
  endfunction

  function automatic int unsigned ram_tiles(int unsigned total, int unsigned size);
    return (total + size - 1) / size;
  endfunction

  // The kind with the least total macro area wins, and of equal areas the one
  // with fewer macros.
  function automatic int unsigned ram_best_kind(ram_table_t macros, int unsigned kinds,
                                                int unsigned depth, int unsigned width);
    int unsigned best = 0;
    int unsigned best_count = '1;
    int unsigned best_area = '1;
    for (int unsigned kind = 0; kind < kinds; kind++) begin
      int unsigned rows = ram_tiles(depth, macros[kind].depth);
      int unsigned cols = ram_tiles(width, macros[kind].width);
      int unsigned count = rows * cols;
      int unsigned area = count * macros[kind].area;
      if ((area < best_area) || ((area == best_area) && (count < best_count))) begin
        best       = kind;
        best_count = count;
        best_area  = area;
      end
    end
    return best;
  endfunction

endpackage

// =============================================================================
// rp_lane_csa.sv : carry-save tree of whole rows
// =============================================================================

module rp_lane_csa #(
    parameter int unsigned ROWS  = 8,
    parameter int unsigned WIDTH = 128
) (
    input  logic [ ROWS-1:0][WIDTH-1:0] rows_i,
    output logic [WIDTH-1:0]            sum_o,
    output logic [WIDTH-1:0]            carry_o
);

  // ---------------------------------------------------------------------------
  // Tree shape
  // ---------------------------------------------------------------------------

  function automatic int unsigned rows_after(int unsigned rows, int unsigned levels);
    int unsigned count = rows;
    for (int unsigned level = 0; level < levels; level++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned level_count(int unsigned rows);
    int unsigned count = rows;
    int unsigned levels = 0;
    for (int unsigned step = 0; step < 64; step++) begin
      if (count > 2) begin
        count = 2 * (count / 3) + count % 3;
        levels++;
      end
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = level_count(ROWS);

  // ---------------------------------------------------------------------------
  // Levels of 3:2 compressors
  // ---------------------------------------------------------------------------

  // Carries that leave the top bit are dropped, so the two outputs add up to
  // the sum of the rows modulo 2^WIDTH. Each compressor is a statement of its
  // own, so that simulators see fixed rows and no loop over the groups.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = rows_after(ROWS, level);

    logic [WIDTH-1:0] rows[COUNT];

    if (level == 0) begin : g_input
      for (genvar row = 0; row < ROWS; row++) begin : g_row
        assign rows[row] = rows_i[row];
      end
    end else begin : g_compress
      localparam int unsigned GROUPS = rows_after(ROWS, level - 1) / 3;
      localparam int unsigned LEFT = rows_after(ROWS, level - 1) % 3;

      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        logic [WIDTH-1:0] first;
        logic [WIDTH-1:0] second;
        logic [WIDTH-1:0] third;
        /* verilator lint_off UNUSEDSIGNAL */  // the top carry leaves the word
        logic [WIDTH-1:0] majority;
        /* verilator lint_on UNUSEDSIGNAL */

        assign first           = g_level[level-1].rows[3*group];
        assign second          = g_level[level-1].rows[3*group+1];
        assign third           = g_level[level-1].rows[3*group+2];
        assign majority        = (first & second) | (first & third) | (second & third);
        assign rows[2*group]   = first ^ second ^ third;
        assign rows[2*group+1] = {majority[WIDTH-2:0], 1'b0};
      end

      for (genvar row = 0; row < LEFT; row++) begin : g_left
        assign rows[2*GROUPS+row] = g_level[level-1].rows[3*GROUPS+row];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign sum_o = g_level[LEVELS].rows[0];

  if (ROWS > 1) begin : g_carry
    assign carry_o = g_level[LEVELS].rows[1];
  end else begin : g_no_carry
    assign carry_o = '0;
  end

endmodule

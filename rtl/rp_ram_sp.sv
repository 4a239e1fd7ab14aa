// =============================================================================
// rp_ram_sp.sv : single-port RAM wrapper
// =============================================================================

// Synthesis maps the array to macros. Simulation does the same, with the
// macro models, when RP_RAM_MACROS is defined.
`ifdef SYNTHESIS
`define RP_RAM_MAPPED
`elsif RP_RAM_MACROS
`define RP_RAM_MAPPED
`endif

module rp_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifndef RP_RAM_MAPPED

  // ---------------------------------------------------------------------------
  // Behavioural model
  // ---------------------------------------------------------------------------
  // Read data is lost one cycle after the read, as in the macros, so a user
  // that expects it to hold fails in every simulation. Two-state simulation
  // gets a random word instead of X.

  logic [WIDTH-1:0] mem_q[DEPTH];

`include "rp_ram_lost.svh"

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
    if (req_i && !we_i) begin
      rdata_o <= mem_q[addr_i];
    end else begin
      rdata_o <= lost_word();
    end
  end

`else

  // ---------------------------------------------------------------------------
  // Macro table
  // ---------------------------------------------------------------------------
  // The kind numbers select the macro instances below.

  localparam int unsigned KINDS = 5;

  localparam rp_ram_pkg::ram_table_t MACROS = '{
      0: '{depth: 2048, width: 39, area: 3354},  // fakeram7_2048x39
      1: '{depth: 256, width: 256, area: 2752},  // fakeram7_256x256
      2: '{depth: 256, width: 128, area: 1376},  // fakeram_256x128
      3: '{depth: 256, width: 64, area: 688},  // fakeram_256x64
      4: '{depth: 64, width: 256, area: 1517},  // fakeram7_64x256
      default: '0
  };

  if (rp_ram_pkg::ram_in_flops(DEPTH, WIDTH)) begin : g_flops

    // -------------------------------------------------------------------------
    // Small array in flip-flops
    // -------------------------------------------------------------------------

    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end

  end else begin : g_macros

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------

    localparam int unsigned KIND = rp_ram_pkg::ram_best_kind(MACROS, KINDS, DEPTH, WIDTH);
    localparam int unsigned M_DEPTH = MACROS[KIND].depth;
    localparam int unsigned M_WIDTH = MACROS[KIND].width;
    localparam int unsigned M_ADDR_W = $clog2(M_DEPTH);
    localparam int unsigned ROWS = rp_ram_pkg::ram_tiles(DEPTH, M_DEPTH);
    localparam int unsigned COLS = rp_ram_pkg::ram_tiles(WIDTH, M_WIDTH);
    localparam int unsigned SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [    M_ADDR_W-1:0] macro_addr;
    logic [       SEL_W-1:0] row_sel;
    logic [       SEL_W-1:0] read_row_q;
    logic [COLS*M_WIDTH-1:0] macro_wdata;
    logic [COLS*M_WIDTH-1:0] row_rdata   [ROWS];
    logic [COLS*M_WIDTH-1:0] rdata;

    if (ROWS > 1) begin : g_split
      assign macro_addr = addr_i[M_ADDR_W-1:0];
      assign row_sel    = addr_i[ADDR_W-1:M_ADDR_W];
    end else begin : g_single
      assign macro_addr = M_ADDR_W'(addr_i);
      assign row_sel    = '0;
    end

    assign macro_wdata = (COLS * M_WIDTH)'(wdata_i);

    // The row of the last cycle's address loads on every edge. Read data is
    // valid only after a read, so the row of any other cycle selects a lost
    // word, and the register stays off the macros' enable nets.
    always_ff @(posedge clk_i) begin
      read_row_q <= row_sel;
    end

    always_comb begin
      rdata = '0;
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (read_row_q == SEL_W'(row)) begin
          rdata = row_rdata[row];
        end
      end
    end

    assign rdata_o = rdata[WIDTH-1:0];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic enable;

      assign enable = req_i && (row_sel == SEL_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [M_WIDTH-1:0] col_wdata;
        logic [M_WIDTH-1:0] col_rdata;

        assign col_wdata                            = macro_wdata[col*M_WIDTH+:M_WIDTH];
        assign row_rdata[row][col*M_WIDTH+:M_WIDTH] = col_rdata;

        if (KIND == 0) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else if (KIND == 1) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else if (KIND == 2) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else if (KIND == 3) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end
      end
    end

  end

`endif

`ifndef SYNTHESIS
  addr_in_range :
  assert property (@(posedge clk_i) req_i |-> (32'(addr_i) < DEPTH));
`endif

endmodule

`undef RP_RAM_MAPPED

// =============================================================================
// rp_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

// Synthesis maps the array to macros. Simulation does the same, with the
// macro models, when RP_RAM_MACROS is defined.
`ifdef SYNTHESIS
`define RP_RAM_MAPPED
`elsif RP_RAM_MACROS
`define RP_RAM_MAPPED
`endif

module rp_ram_1r1w #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifndef RP_RAM_MAPPED

  // ---------------------------------------------------------------------------
  // Behavioural model
  // ---------------------------------------------------------------------------
  // A read of the address written in the same cycle returns the old word.
  // Read data is lost one cycle after the read, as in the macros, so a user
  // that expects it to hold fails in every simulation. Two-state simulation
  // gets a random word instead of X.

  logic [WIDTH-1:0] mem_q[DEPTH];

`include "rp_ram_lost.svh"

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end else begin
      rdata_o <= lost_word();
    end
  end

`else

  // ---------------------------------------------------------------------------
  // Macro table
  // ---------------------------------------------------------------------------
  // The kind numbers select the macro instances below. fakeregfile_128x64 is
  // left out, and a 128-word array takes two rows of fakeregfile_64x64: its
  // M4 supply stripes start 24 nm past the end of its pins, and the router
  // could not reach them without spacing faults.

  localparam int unsigned KINDS = 2;

  localparam rp_ram_pkg::ram_table_t MACROS = '{
      0: '{depth: 64, width: 64, area: 229},  // fakeregfile_64x64
      1: '{depth: 32, width: 46, area: 82},  // fakeregfile_32x46
      default: '0
  };

  if (rp_ram_pkg::ram_in_flops(DEPTH, WIDTH)) begin : g_flops

    // -------------------------------------------------------------------------
    // Small array in flip-flops
    // -------------------------------------------------------------------------

    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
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

    logic [    M_ADDR_W-1:0] macro_waddr;
    logic [    M_ADDR_W-1:0] macro_raddr;
    logic [       SEL_W-1:0] write_sel;
    logic [       SEL_W-1:0] read_sel;
    logic [       SEL_W-1:0] read_row_q;
    logic [COLS*M_WIDTH-1:0] macro_wdata;
    logic [COLS*M_WIDTH-1:0] row_rdata   [ROWS];
    logic [COLS*M_WIDTH-1:0] rdata;

    if (ROWS > 1) begin : g_split
      assign macro_waddr = waddr_i[M_ADDR_W-1:0];
      assign macro_raddr = raddr_i[M_ADDR_W-1:0];
      assign write_sel   = waddr_i[ADDR_W-1:M_ADDR_W];
      assign read_sel    = raddr_i[ADDR_W-1:M_ADDR_W];
    end else begin : g_single
      assign macro_waddr = M_ADDR_W'(waddr_i);
      assign macro_raddr = M_ADDR_W'(raddr_i);
      assign write_sel   = '0;
      assign read_sel    = '0;
    end

    assign macro_wdata = (COLS * M_WIDTH)'(wdata_i);

    // The row of the last cycle's address loads on every edge. Read data is
    // valid only after a read, so the row of any other cycle selects a lost
    // word, and the register stays off the macros' enable nets.
    always_ff @(posedge clk_i) begin
      read_row_q <= read_sel;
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
      logic write_enable;
      logic read_enable;

      assign write_enable = we_i && (write_sel == SEL_W'(row));
      assign read_enable  = re_i && (read_sel == SEL_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [M_WIDTH-1:0] col_wdata;
        logic [M_WIDTH-1:0] col_rdata;

        assign col_wdata                            = macro_wdata[col*M_WIDTH+:M_WIDTH];
        assign row_rdata[row][col*M_WIDTH+:M_WIDTH] = col_rdata;

        if (KIND == 0) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (macro_waddr),
              .wdata_in (col_wdata),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (macro_raddr),
              .rdata_out(col_rdata)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (macro_waddr),
              .wdata_in (col_wdata),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (macro_raddr),
              .rdata_out(col_rdata)
          );
        end
      end
    end

  end

`endif

`ifndef SYNTHESIS
  write_in_range :
  assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < DEPTH));
  read_in_range :
  assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < DEPTH));
`endif

endmodule

`undef RP_RAM_MAPPED

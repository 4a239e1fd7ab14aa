// =============================================================================
// rp_dma_rowbuf.sv : chunk buffer, one RAM per beat column
// =============================================================================

module rp_dma_rowbuf #(
    parameter  int unsigned SLOTS   = 32,
    parameter  int unsigned COLUMNS = 16,
    parameter  int unsigned WIDTH   = 512,
    localparam int unsigned SLOT_W  = $clog2(SLOTS)
) (
    input  logic                           clk_i,
    input  logic [COLUMNS-1:0]             we_i,
    input  logic [COLUMNS-1:0][SLOT_W-1:0] waddr_i,
    input  logic [COLUMNS-1:0][ WIDTH-1:0] wdata_i,
    input  logic [COLUMNS-1:0]             re_i,
    input  logic [ SLOT_W-1:0]             raddr_i,
    output logic [COLUMNS-1:0][ WIDTH-1:0] rdata_o
);

  // Beat b of a slot sits in column b, so a whole row of beats can be read or
  // written in one cycle while single beats stream on the other side.
  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    rp_ram_1r1w #(
        .DEPTH(SLOTS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (we_i[column]),
        .waddr_i(waddr_i[column]),
        .wdata_i(wdata_i[column]),
        .re_i   (re_i[column]),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o[column])
    );
  end

endmodule

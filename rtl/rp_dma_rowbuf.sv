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
    // the reset only clears the bookkeeping of the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                           rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [COLUMNS-1:0]             we_i,
    input  logic [COLUMNS-1:0][SLOT_W-1:0] waddr_i,
    input  logic [COLUMNS-1:0][ WIDTH-1:0] wdata_i,
    input  logic [COLUMNS-1:0]             re_i,
    input  logic [COLUMNS-1:0][SLOT_W-1:0] raddr_i,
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
        .raddr_i(raddr_i[column]),
        .rdata_o(rdata_o[column])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // A beat counts as unread from its write until its first read. Rows can be
  // read again while they wait for the scratchpad, so later reads of the same
  // beat are legal until the next write.

`ifndef SYNTHESIS
  logic [SLOTS-1:0][COLUMNS-1:0] written_q;
  logic [SLOTS-1:0][COLUMNS-1:0] unread_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      unread_q  <= '0;
    end else begin
      for (int column = 0; column < COLUMNS; column++) begin
        if (re_i[column]) begin
          unread_q[raddr_i[column]][column] <= 1'b0;
        end
        if (we_i[column]) begin
          written_q[waddr_i[column]][column] <= 1'b1;
          unread_q[waddr_i[column]][column]  <= 1'b1;
        end
      end
    end
  end

  for (genvar column = 0; column < COLUMNS; column++) begin : g_check
    no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      we_i[column] |-> !unread_q[waddr_i[column]][column]);
    read_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      re_i[column] |-> written_q[raddr_i[column]][column]);
    no_read_during_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      re_i[column] && we_i[column] |-> raddr_i[column] != waddr_i[column]);
    reread_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      re_i[column] ##1 re_i[column] && $stable(raddr_i[column])
          && !($past(we_i[column]) && $past(waddr_i[column]) == raddr_i[column])
      |=> $stable(rdata_o[column]));
  end
`endif

endmodule

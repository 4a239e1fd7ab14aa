// =============================================================================
// rp_bconv_result.sv : result rows of the conversion array
// =============================================================================

module rp_bconv_result #(
    parameter  int unsigned ROWS  = 16,
    parameter  int unsigned HALF  = 512,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input  logic             clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by disable iff in assertions
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             claim_i,
    input  logic             write_i,
    input  logic             high_i,
    input  logic [ROW_W-1:0] write_row_i,
    input  logic [ HALF-1:0] wdata_i,
    input  logic             drain_i,
    input  logic             release_i,
    input  logic             re_i,
    input  logic [ROW_W-1:0] raddr_i,
    output logic [ HALF-1:0] low_o,
    output logic [ HALF-1:0] high_o,
    output logic [  ROW_W:0] used_o,
    output logic [  ROW_W:0] ready_o,
    output logic [ROW_W-1:0] read_row_o
);

  logic             filled;
  logic [  ROW_W:0] used_q;
  logic [  ROW_W:0] ready_q;
  logic [ROW_W-1:0] read_row_q;

  // a row is ready once its high half is written
  assign filled = write_i && high_i;

  // ---------------------------------------------------------------------------
  // Row halves
  // ---------------------------------------------------------------------------

  rp_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(HALF)
  ) u_low (
      .clk_i  (clk_i),
      .we_i   (write_i && !high_i),
      .waddr_i(write_row_i),
      .wdata_i(wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(low_o)
  );

  rp_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(HALF)
  ) u_high (
      .clk_i  (clk_i),
      .we_i   (filled),
      .waddr_i(write_row_i),
      .wdata_i(wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(high_o)
  );

  // ---------------------------------------------------------------------------
  // Row counts
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q     <= '0;
      ready_q    <= '0;
      read_row_q <= '0;
    end else begin
      used_q  <= used_q + (ROW_W + 1)'(claim_i) - (ROW_W + 1)'(release_i);
      ready_q <= ready_q + (ROW_W + 1)'(filled) - (ROW_W + 1)'(drain_i);
      if (drain_i) begin
        read_row_q <= read_row_q + 1'b1;
      end
    end
  end

  assign used_o     = used_q;
  assign ready_o    = ready_q;
  assign read_row_o = read_row_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  result_rows_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (used_q <= (ROW_W + 1)'(ROWS)) && (ready_q <= used_q));

  drain_of_ready_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_i |-> ready_q != '0);
`endif

endmodule

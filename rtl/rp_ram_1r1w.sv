// =============================================================================
// rp_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module rp_ram_1r1w #(
  parameter int unsigned DEPTH  = 32,
  parameter int unsigned WIDTH  = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [WIDTH-1:0]  rdata_o
);

  // ---------------------------------------------------------------------------
  // Behavioural model
  // ---------------------------------------------------------------------------

  // A read of the address written in the same cycle returns the old word.
  logic [WIDTH-1:0] mem_q [DEPTH];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

`ifndef SYNTHESIS
  write_in_range : assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < DEPTH));
  read_in_range : assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < DEPTH));
`endif

endmodule

// =============================================================================
// rp_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module rp_ram_sp #(
  parameter int unsigned DEPTH  = 256,
  parameter int unsigned WIDTH  = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              req_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  output logic [WIDTH-1:0]  rdata_o
);

  // ---------------------------------------------------------------------------
  // Behavioural model
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] mem_q [DEPTH];

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

`ifndef SYNTHESIS
  addr_in_range : assert property (@(posedge clk_i) req_i |-> (32'(addr_i) < DEPTH));
`endif

endmodule

// =============================================================================
// tb_simrule.sv : one assertion that a test can make fail
// =============================================================================

module tb_simrule (
  input logic clk,
  input logic rst_n,
  input logic fire
);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  fire_low :
  assert property (@(posedge clk) disable iff (!rst_n) !fire)
  else $error("fire is high");

endmodule

// =============================================================================
// rp_prng_core_syn.sv : one SHAKE128 core, for layout
// =============================================================================

// The core is the same in every build, so CFG_SEL only matches the layout
// targets' parameter. The cores of rp_prng differ in PHASE alone, which sets
// the reset values of the round counters.
module rp_prng_core_syn #(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned CFG_SEL = 2
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic          clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input  logic          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          load_i,
    input  logic [1599:0] absorbed_i,
    output logic          boundary_o,
    output logic          stream_o,
    output logic [1599:0] state_o
);

  rp_prng_core #(
      .PHASE(0)
  ) u_core (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .load_i    (load_i),
      .absorbed_i(absorbed_i),
      .boundary_o(boundary_o),
      .stream_o  (stream_o),
      .state_o   (state_o)
  );

endmodule

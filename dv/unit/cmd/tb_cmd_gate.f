// =============================================================================
// tb_cmd_gate.f : rp_cmd testbench with a netlist beside the RTL
// =============================================================================
-F ../../../rtl/rp_cmd.f
tb_cmd.sv

// =============================================================================
// rp_tb_gate.f : harness of a top-level netlist, without the RTL
// =============================================================================
+incdir+../../rtl
../../rtl/rp_pkg.sv
-F rp_tb_axi.f
rp_tb_gate.sv

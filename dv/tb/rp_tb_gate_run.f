// =============================================================================
// rp_tb_gate_run.f : file-driven harness of a top-level netlist or RTL top
// =============================================================================
+incdir+../../rtl
rp_tb_gate_mem.sv
rp_tb_gate_run.sv

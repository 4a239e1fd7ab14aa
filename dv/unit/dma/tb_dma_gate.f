// =============================================================================
// tb_dma_gate.f : rp_dma testbench around a netlist, without the RTL
// =============================================================================
+incdir+../../../rtl
+define+RP_GATE_DMA
../../../rtl/rp_pkg.sv
-F ../../tb/rp_tb_axi.f
tb_dma.sv

rp_pkg.sv
rp_dma_pkg.sv
rp_ram_pkg.sv
rp_ram_1r1w.sv
rp_fifo.sv
rp_dma_split.sv
rp_dma_xor.sv
rp_dma_rowbuf.sv
rp_dma_load.sv
rp_dma_store.sv
rp_dma_client.sv
rp_dma_read_issue.sv
rp_dma_write_issue.sv
rp_dma_port.sv
rp_key_walk.sv
rp_dma_stream.sv
rp_dma.sv
+incdir+.

+incdir+.
rp_pkg.sv
rp_ram_pkg.sv
rp_ram_1r1w.sv
rp_fifo.sv
rp_link_ready.sv
rp_link_ctx.sv
rp_link_rx.sv
rp_link_tx.sv
rp_link.sv

rp_pkg.sv
rp_bconv_pkg.sv
rp_scale_pkg.sv
rp_ram_pkg.sv
rp_ram_1r1w.sv
rp_fifo.sv
rp_scale_store.sv
rp_scale.sv

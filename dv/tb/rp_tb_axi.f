+incdir+.
rp_tb_axi_flat.sv

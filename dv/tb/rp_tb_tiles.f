-F ../../rtl/rp_top.f
-F rp_tb_axi.f
rp_tb_tiles.sv

-F ../../rtl/rp_top.f
rp_tb_top.sv

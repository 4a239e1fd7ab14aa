+incdir+.
rp_pkg.sv
rp_ram_pkg.sv
rp_ram_1r1w.sv
rp_auto_ctl.sv
rp_auto_net.sv
rp_uop_table.sv
rp_spad_req_reg.sv
rp_auto.sv

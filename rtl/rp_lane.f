rp_pkg.sv
rp_ram_pkg.sv
rp_ram_1r1w.sv
rp_lane_csa.sv
rp_lane_add.sv
rp_lane_add3.sv
rp_lane_mul16.sv
rp_mont.sv
rp_lane_slice.sv
rp_lane.sv
rp_lane_ctrl.sv
rp_uop_table.sv
rp_spad_req_reg.sv
rp_ew.sv
+incdir+.

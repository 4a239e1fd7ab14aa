rp_pkg.sv
rp_bconv_pkg.sv
rp_bconv_ctl_pkg.sv
rp_ram_pkg.sv
rp_ram_1r1w.sv
rp_lane_csa.sv
rp_lane_add.sv
rp_lane_mul16.sv
rp_mont.sv
rp_bconv_mul.sv
rp_bconv_padd.sv
rp_bconv_redc.sv
rp_bconv_red.sv
rp_bconv_col.sv
rp_bconv_ip_read.sv
rp_bconv_result.sv
rp_bconv_term.sv
rp_spad_req_reg.sv
rp_bconv_front.sv
rp_bconv_ctrl.sv
rp_bconv.sv
+incdir+.

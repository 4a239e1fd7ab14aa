rp_pkg.sv
rp_ram_pkg.sv
rp_ram_1r1w.sv
rp_ntt_pkg.sv
rp_twf_mul.sv
rp_twf_const.sv
rp_twf_spread.sv
rp_twf_walk.sv
rp_twf_ring.sv
rp_twf_seed.sv
rp_twf.sv
rp_ntt_perm.sv
rp_ntt_buf.sv
rp_ntt_core.sv
rp_ntt_move.sv
rp_ntt_sched.sv
rp_ntt.sv
+incdir+.

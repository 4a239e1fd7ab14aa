+incdir+.
rp_pkg.sv
rp_ram_pkg.sv
rp_ram_1r1w.sv
rp_prng_round.sv
rp_prng_core.sv
rp_prng_sampler.sv
rp_prng_writer.sv
rp_key_walk.sv
rp_prng_seq.sv
rp_prng.sv

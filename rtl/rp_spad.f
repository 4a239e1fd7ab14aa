rp_pkg.sv
rp_ecc_pkg.sv
rp_ram_pkg.sv
rp_ram_sp.sv
rp_ecc_enc.sv
rp_ecc_dec.sv
rp_spad_arb.sv
rp_spad_bank.sv
rp_spad.sv
+incdir+.

# =============================================================================
# credits.sby : window credits of the key-stream walk, k-induction
# =============================================================================

[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS rtl/rp_pkg.sv rtl/rp_key_walk.sv credits_harness.sv --top credits_harness
prep -top credits_harness

[files]
rtl/rp_pkg.sv ../../../rtl/rp_pkg.sv
rtl/rp_key_walk.sv ../../../rtl/rp_key_walk.sv
credits_harness.sv

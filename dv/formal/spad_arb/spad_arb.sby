# =============================================================================
# spad_arb.sby : scratchpad arbiter grants and waiting bound
# =============================================================================

[options]
mode bmc
depth 48

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl rtl/rp_pkg.sv rtl/rp_spad_arb.sv spad_arb_harness.sv --top spad_arb_harness -G PORTS=8 -G STARVE_CYCLES=8
prep -top spad_arb_harness

[files]
rtl/rp_pkg.sv ../../../rtl/rp_pkg.sv
rtl/rp_spad_arb.sv ../../../rtl/rp_spad_arb.sv
spad_arb_harness.sv

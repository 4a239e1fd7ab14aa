# =============================================================================
# cmd_sb.sby : scoreboard issue order
# =============================================================================

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl rtl/rp_pkg.sv rtl/rp_cmd_pkg.sv rtl/rp_cmd_sb.sv cmd_sb_harness.sv --top cmd_sb_harness
prep -top cmd_sb_harness

[files]
rtl/rp_pkg.sv ../../../rtl/rp_pkg.sv
rtl/rp_cmd_pkg.sv ../../../rtl/rp_cmd_pkg.sv
rtl/rp_cmd_sb.sv ../../../rtl/rp_cmd_sb.sv
cmd_sb_harness.sv

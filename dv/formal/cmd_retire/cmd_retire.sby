# =============================================================================
# cmd_retire.sby : retirement order, status and handle updates
# =============================================================================

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl rtl/rp_pkg.sv rtl/rp_cmd_pkg.sv rtl/rp_ram_pkg.sv common/rp_ram_1r1w.sv rtl/rp_cmd_inc.sv rtl/rp_cmd_retire.sv cmd_retire_harness.sv --top cmd_retire_harness
prep -top cmd_retire_harness

[files]
rtl/rp_pkg.sv ../../../rtl/rp_pkg.sv
rtl/rp_cmd_pkg.sv ../../../rtl/rp_cmd_pkg.sv
rtl/rp_ram_pkg.sv ../../../rtl/rp_ram_pkg.sv
rtl/rp_cmd_inc.sv ../../../rtl/rp_cmd_inc.sv
rtl/rp_cmd_retire.sv ../../../rtl/rp_cmd_retire.sv
common/rp_ram_1r1w.sv ../common/rp_ram_1r1w.sv
cmd_retire_harness.sv

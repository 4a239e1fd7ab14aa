# =============================================================================
# link_cover.sby : reached states of the link receive harness
# =============================================================================

[options]
mode cover
depth 30

[engines]
smtbmc yices

[script]
read_slang -I rtl rtl/rp_pkg.sv rtl/rp_ram_pkg.sv common/rp_ram_1r1w.sv rtl/rp_link_rx.sv link_harness.sv --top link_harness
prep -top link_harness
memory_map

[files]
rtl/rp_pkg.sv ../../../rtl/rp_pkg.sv
rtl/rp_ram_pkg.sv ../../../rtl/rp_ram_pkg.sv
rtl/rp_link_rx.sv ../../../rtl/rp_link_rx.sv
common/rp_ram_1r1w.sv ../common/rp_ram_1r1w.sv
link_harness.sv

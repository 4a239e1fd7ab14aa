# =============================================================================
# link.sby : receive side of the tile link unit, bounded
# =============================================================================

[options]
mode bmc
depth 18

[engines]
abc bmc3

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

# =============================================================================
# split.sby : DMA burst split at a 4 KiB page
# =============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl rtl/rp_pkg.sv rtl/rp_dma_pkg.sv rtl/rp_dma_split.sv split_harness.sv --top split_harness
prep -top split_harness

[files]
rtl/rp_pkg.sv ../../../rtl/rp_pkg.sv
rtl/rp_dma_pkg.sv ../../../rtl/rp_dma_pkg.sv
rtl/rp_dma_split.sv ../../../rtl/rp_dma_split.sv
split_harness.sv

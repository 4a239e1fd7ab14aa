# =============================================================================
# fifo_ram.sby : RAM-body FIFO, order and occupancy
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl rtl/rp_pkg.sv rtl/rp_ram_pkg.sv common/rp_ram_1r1w.sv rtl/rp_fifo.sv fifo_harness.sv --top fifo_harness -G DEPTH=4 -G USE_RAM=1
prep -top fifo_harness
memory_map

[files]
rtl/rp_pkg.sv ../../../rtl/rp_pkg.sv
rtl/rp_ram_pkg.sv ../../../rtl/rp_ram_pkg.sv
rtl/rp_fifo.sv ../../../rtl/rp_fifo.sv
common/rp_ram_1r1w.sv ../common/rp_ram_1r1w.sv
fifo_harness.sv ../fifo/fifo_harness.sv

# =============================================================================
# cmd_fifo.sby : command FIFO, order and occupancy
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl rtl/rp_pkg.sv rtl/rp_ram_pkg.sv common/rp_ram_1r1w.sv rtl/rp_cmd_fifo.sv cmd_fifo_harness.sv --top cmd_fifo_harness -G DEPTH=4
prep -top cmd_fifo_harness
memory_map

[files]
rtl/rp_pkg.sv ../../../rtl/rp_pkg.sv
rtl/rp_ram_pkg.sv ../../../rtl/rp_ram_pkg.sv
rtl/rp_cmd_fifo.sv ../../../rtl/rp_cmd_fifo.sv
common/rp_ram_1r1w.sv ../common/rp_ram_1r1w.sv
cmd_fifo_harness.sv

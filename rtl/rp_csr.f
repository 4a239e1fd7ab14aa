rp_pkg.sv
rp_ram_pkg.sv
rp_ram_1r1w.sv
rp_csr_count.sv
rp_csr_perf.sv
rp_csr_link.sv
rp_csr_regs.sv
rp_csr_part.sv
rp_csr_table_read.sv
rp_csr_basis.sv
rp_csr.sv

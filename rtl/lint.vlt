`verilator_config
// =============================================================================
// lint.vlt : Verilator waivers, each with its reason
// =============================================================================

// the package holds the constants of every build and of software; each build uses part of them
lint_off -rule UNUSEDPARAM -file "*/rp_pkg.sv"

// derived-size functions take the whole configuration and read one or two fields of it
lint_off -rule UNUSEDSIGNAL -file "*/rp_pkg.sv" -match "*function variable*cfg*"

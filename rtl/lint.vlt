`verilator_config
// =============================================================================
// lint.vlt : Verilator waivers, each with its reason
// =============================================================================

// the package holds the constants of every build and of software; each build uses part of them
lint_off -rule UNUSEDPARAM -file "*/rp_pkg.sv"

// derived-size functions take the whole configuration and read one or two fields of it
lint_off -rule UNUSEDSIGNAL -file "*/rp_pkg.sv" -match "*function variable*cfg*"

// a full-size scratchpad request or lane request is 9,029 or 16,414 bits, and '0 fills it whole
lint_off -rule WIDTHCONCAT -file "*" -match "*Replication of more that --replication-limit 8192 is suspect*"

// every module takes the configuration struct; the lane queue dispatcher reads none of its fields
lint_off -rule UNUSEDPARAM -file "*/rp_lane_ctrl.sv" -match "*'CFG'*"

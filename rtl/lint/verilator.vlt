// =============================================================================
// lint/verilator.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config


// Package constants are shared with the testbench and the register header,
// and not every build reads each of them
lint_off -rule UNUSEDPARAM -file "*/prt_pkg.sv"

`verilator_config
// Waivers for Verilator -Wall. Each names the rule, the files and the reason.

// The shared package declares every field of the specification, and its constant
// functions take the whole configuration struct and use a few fields of it; a single lint
// top uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/idn_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/idn_pkg.sv"

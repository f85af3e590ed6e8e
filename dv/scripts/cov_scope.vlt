`verilator_config
// Scope of the code coverage of the bench builds (dv/scripts/run_tests.sh): the RTL only.
// The testbench and the Verilator library get no line or branch points (fewer counters to
// build and run); the covergroups of the testbench (--coverage-user) are kept.
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"

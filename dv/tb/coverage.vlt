// =============================================================================
// coverage.vlt : line and branch coverage of the RTL only
// =============================================================================

`verilator_config

// Testbench, model and simulator library
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"

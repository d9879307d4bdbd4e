`verilator_config
// =============================================================================
// coverage.vlt : files left out of the coverage build
// =============================================================================

// Testbench, checkers and macro models are not counted. Their points are not
// built at all, which keeps the top-level model small enough to compile fast.
coverage_off -file "*dv/*"
coverage_off -file "*_checker.sv"
coverage_off -file "*macro_models/*"
coverage_off -file "*verilated_std.sv"

// =============================================================================
// coverage.vlt  Coverage exclusions for Verilator
// =============================================================================

`verilator_config

// Testbench wrappers and macro models are not part of the design
coverage_off -file "*dv/*"

// Bound checkers only observe the design
coverage_off -file "*rtl/checkers/*"

// ============================================================================
// coverage.vlt: coverage scope of the test builds
// ============================================================================

`verilator_config

// Testbench and checkers
coverage_off -file "dv/*"

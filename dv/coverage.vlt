// ============================================================================
// coverage.vlt  Files left out of line and branch coverage
// ============================================================================
`verilator_config

// Checkers, RAM models and testbench
coverage_off -file "*rtl/chk/*"
coverage_off -file "*rtl/sim/*"
coverage_off -file "*dv/*"

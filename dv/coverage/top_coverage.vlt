`verilator_config
// ============================================================================
// top_coverage.vlt : units left out of top-level line coverage
// ============================================================================
// The mixer bank, CIC bank and filter engine run every clock of every
// carrier, and their counters tripled the run time of the top-level suite.
// Their lines and branches are measured by their own testbenches.
coverage_off -file "*rtl/mixer/*"
coverage_off -file "*rtl/cic/*"
coverage_off -file "*rtl/filter/*"

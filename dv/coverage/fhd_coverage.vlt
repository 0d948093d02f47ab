`verilator_config

// Coverage exclusions. Every coverage_off line carries its reason in the comment above it,
// and scripts/coverage_report.py refuses an exclusion without one.

// Bound checkers are verification code, not design
coverage_off -file "*rtl/chk/*"

// Testbenches, unit benches and cover point monitors are verification code
coverage_off -file "*dv/*"

// The simulator's standard library is not design
coverage_off -file "*verilated_std.sv"

`verilator_config

// Coverage exclusions. Every coverage_off line carries its reason in the comment above it,
// and scripts/coverage_report.py refuses an exclusion without one.

// Bound checkers are verification code, not design
coverage_off -file "*rtl/chk/*"

// Testbenches, unit benches and cover point monitors are verification code
coverage_off -file "*dv/*"

// The simulator's standard library is not design
coverage_off -file "*verilated_std.sv"

// Constant functions of the package, called only in parameter expressions at elaboration
coverage_off -file "*rtl/fhd_pkg.sv" -lines 22-42
coverage_off -file "*rtl/fhd_pkg.sv" -lines 57-59
coverage_off -file "*rtl/fhd_pkg.sv" -lines 152-154

// Constant functions sizing the carry-save counter, called only at elaboration
coverage_off -file "*rtl/fhd_trie_count.sv" -lines 17-36

// Default arms of state machine cases, which only send the machine back to idle from an
// encoding that has no arm of its own
coverage_off -file "*rtl/fhd_alloc.sv" -lines 363
coverage_off -file "*rtl/fhd_aupd_seq.sv" -lines 335-337
coverage_off -file "*rtl/fhd_ctl_disp.sv" -lines 77
coverage_off -file "*rtl/fhd_ctl_regs.sv" -lines 137
coverage_off -file "*rtl/fhd_rupd.sv" -lines 649
coverage_off -file "*rtl/fhd_rupd_copy.sv" -lines 109
coverage_off -file "*rtl/fhd_rupd_walk.sv" -lines 223

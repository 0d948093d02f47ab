`verilator_config

// Coverage exclusions. Every coverage_off line carries its reason in the comment above it, and
// an exclusion of RTL lines ends with the text its first line starts with. The report refuses an
// exclusion without a reason, and one whose first line no longer starts with that text.

// Bound checkers are verification code, not design
coverage_off -file "*rtl/chk/*"

// Testbenches, unit benches and cover point monitors are verification code
coverage_off -file "*dv/*"

// The simulator's standard library is not design
coverage_off -file "*verilated_std.sv"

// Constant functions of the package, called only in parameter expressions at elaboration
coverage_off -file "*rtl/fhd_pkg.sv" -lines 22-42  // starts: function automatic int unsigned ram_tile_rows
coverage_off -file "*rtl/fhd_pkg.sv" -lines 57-59  // starts: function automatic logic [PHASE_W-1:0] update_phase
coverage_off -file "*rtl/fhd_pkg.sv" -lines 160-162  // starts: function automatic int unsigned level_width

// Constant functions sizing the carry-save counter, called only at elaboration
coverage_off -file "*rtl/fhd_trie_count.sv" -lines 17-36  // starts: function automatic int unsigned stage_numbers

// Default arms of state machine cases, which only send the machine back to idle from an
// encoding that has no arm of its own
coverage_off -file "*rtl/fhd_alloc_list.sv" -lines 422  // starts: default: state <= S_IDLE;
coverage_off -file "*rtl/fhd_alloc_node.sv" -lines 693  // starts: default: state <= NODE_IDLE;
coverage_off -file "*rtl/fhd_aupd_seq.sv" -lines 375-377  // starts: default: begin
coverage_off -file "*rtl/fhd_ctl_disp.sv" -lines 77  // starts: default: state <= DISP_IDLE;
coverage_off -file "*rtl/fhd_ctl_regs.sv" -lines 137  // starts: default: state <= AXIL_IDLE;
coverage_off -file "*rtl/fhd_rupd_copy.sv" -lines 105  // starts: default: state <= C_IDLE;
coverage_off -file "*rtl/fhd_rupd_seq.sv" -lines 575  // starts: default: state <= S_IDLE;
coverage_off -file "*rtl/fhd_rupd_walk.sv" -lines 345  // starts: default: state <= W_IDLE;

// Trie key stages between the probe and level 0, an empty loop at the current offsets
// (OFS_PROBE + 2 is past OFS_LEVEL0)
coverage_off -file "*rtl/fhd_key.sv" -lines 176-180  // starts: for (int unsigned stage = OFS_PROBE + 2;

// Zero-seed fix-up of the RAM simulation model's random fill, reached for one seed in 2^32
coverage_off -file "*rtl/fhd_ram_sp.sv" -lines 92-94  // starts: if (state == 0) begin

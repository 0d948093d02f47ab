// ACL lookup types

package fhd_acl_pkg;
  import fhd_pkg::*;

  // Resolve tree over bank slots and stash entries
  localparam int unsigned RESOLVE_CANDIDATES = ACL_CANDIDATES + STASH_ENTRIES;
  localparam int unsigned RESOLVE_LEVELS = $clog2(RESOLVE_CANDIDATES);
  localparam int unsigned LEVELS_PER_CYCLE = 2;
  localparam int unsigned RESOLVE_CYCLES = (RESOLVE_LEVELS + LEVELS_PER_CYCLE - 1) / LEVELS_PER_CYCLE;

  typedef struct packed {
    logic                 hit;
    logic [PRIO_W-1:0]    prio;
    logic [RULE_ID_W-1:0] rule_id;
    logic [ACTION_W-1:0]  action;
  } acl_candidate_t;

  // Check a stored key and its range references against the probe
  function automatic logic rule_matches(input acl_key_t stored_key, input range_ref_t range0,
                                        input range_ref_t range1, input acl_key_t key,
                                        input acl_key_t mask, input logic [RANGES-1:0] range_hit);
    logic key_equal;
    logic range0_ok;
    logic range1_ok;
    key_equal = (stored_key == (key & mask));
    range0_ok = !range0.valid || range_hit[range0.index];
    range1_ok = !range1.valid || range_hit[range1.index];
    return key_equal && range0_ok && range1_ok;
  endfunction

endpackage

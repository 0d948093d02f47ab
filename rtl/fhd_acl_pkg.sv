// ACL lookup types

package fhd_acl_pkg;
  import fhd_pkg::*;

  localparam int unsigned LEVELS_PER_CYCLE = 2;

  // Stash reduction, from the stash compare to the cycle the bank candidates are registered
  localparam int unsigned STASH_LEVELS = $clog2(STASH_ENTRIES);
  localparam int unsigned STASH_LEAVES = 1 << STASH_LEVELS;
  localparam int unsigned STASH_STAGES = LAT_ACL - 1;
  localparam int unsigned STASH_REDUCED_LEVELS =
      (STASH_LEVELS < LEVELS_PER_CYCLE * STASH_STAGES) ? STASH_LEVELS
      : LEVELS_PER_CYCLE * STASH_STAGES;
  localparam int unsigned STASH_WINNERS = STASH_LEAVES >> STASH_REDUCED_LEVELS;

  // Resolve tree over bank slots and the stash winners
  localparam int unsigned RESOLVE_CANDIDATES = ACL_CANDIDATES + STASH_WINNERS;
  localparam int unsigned RESOLVE_LEVELS = $clog2(RESOLVE_CANDIDATES);
  localparam int unsigned RESOLVE_CYCLES = (RESOLVE_LEVELS + LEVELS_PER_CYCLE - 1) / LEVELS_PER_CYCLE;

  typedef struct packed {
    logic                 hit;
    logic [PRIO_W-1:0]    prio;
    logic [RULE_ID_W-1:0] rule_id;
    logic [ACTION_W-1:0]  action;
  } acl_candidate_t;

  // Levels of the stash reduction done before a stage and in it
  function automatic int unsigned stash_levels_before(input int unsigned stage);
    return (stage * LEVELS_PER_CYCLE < STASH_REDUCED_LEVELS) ? stage * LEVELS_PER_CYCLE
        : STASH_REDUCED_LEVELS;
  endfunction

  function automatic int unsigned stash_stage_levels(input int unsigned stage);
    return stash_levels_before(stage + 1) - stash_levels_before(stage);
  endfunction

  // Prefer a hit, then the higher priority, then the lower rule ID
  function automatic acl_candidate_t pick_candidate(input acl_candidate_t first,
                                                    input acl_candidate_t second);
    if ({first.hit, first.prio, ~first.rule_id} >= {second.hit, second.prio, ~second.rule_id}) begin
      return first;
    end
    return second;
  endfunction

  // A range reference uses the low bits of its index that select a configured checker
  function automatic logic range_ok(input range_ref_t reference,
                                    input logic [RANGES-1:0] range_hit);
    return !reference.valid || range_hit[reference.index[RANGE_SELECT_W-1:0]];
  endfunction

  // Check a stored key and its range references against the probe
  function automatic logic rule_matches(input acl_key_t stored_key, input range_ref_t range0,
                                        input range_ref_t range1, input acl_key_t key,
                                        input acl_key_t mask, input logic [RANGES-1:0] range_hit);
    return (stored_key == (key & mask)) && range_ok(range0, range_hit) &&
        range_ok(range1, range_hit);
  endfunction

endpackage

// ACL stash

module fhd_acl_stash
  import fhd_pkg::*;
  import fhd_acl_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           fhd_slot_if.unit                     slot,
           fhd_stash_if.acl                     stash,
    input  tuple_cfg_t      [   ACL_TUPLES-1:0] tuples,
    input  logic                                probe_valid,
    input  acl_key_t                            key,
    input  logic            [   ACL_TUPLES-1:0] tuple_active,
    input  logic            [       RANGES-1:0] range_hit,
    output acl_candidate_t  [STASH_ENTRIES-1:0] candidates
);

  localparam logic [PHASE_W-1:0] UPDATE_PHASE = update_phase(OFS_PROBE);
  localparam int unsigned ALIGN_STAGES = LAT_ACL;

  logic                                                                   write;
  logic           [STASH_ENTRIES-1:0]                                     entry_valid;
  logic           [STASH_ENTRIES-1:0][      TUPLE_W-1:0]                  entry_tuple;
  logic           [STASH_ENTRIES-1:0][     ACL_WAYS-1:0][ACL_INDEX_W-1:0] entry_bucket;
  acl_key_t       [STASH_ENTRIES-1:0]                                     entry_mask;
  acl_rule_t      [STASH_ENTRIES-1:0]                                     entry_rule;
  acl_candidate_t [STASH_ENTRIES-1:0]                                     candidates_next;
  acl_candidate_t [ ALIGN_STAGES-1:0][STASH_ENTRIES-1:0]                  candidates_q;

  // Grant writes in the ACL banks' update cycle
  assign write = stash.wr_req && (slot.phase == UPDATE_PHASE) && !slot.sweep;
  assign stash.wr_ack = write;

  // Store entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else if (write) begin
      entry_valid[stash.wr_index] <= stash.wr_entry.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      entry_tuple[stash.wr_index]  <= stash.wr_entry.tuple;
      entry_bucket[stash.wr_index] <= stash.wr_entry.bucket;
      entry_mask[stash.wr_index]   <= stash.wr_entry.mask;
      entry_rule[stash.wr_index]   <= stash.wr_entry.rule;
    end
  end

  // Export contents
  always_comb begin
    for (int unsigned index = 0; index < STASH_ENTRIES; index++) begin
      stash.entries[index].valid  = entry_valid[index];
      stash.entries[index].tuple  = entry_tuple[index];
      stash.entries[index].bucket = entry_bucket[index];
      stash.entries[index].mask   = entry_mask[index];
      stash.entries[index].rule   = entry_rule[index];
    end
  end

  // Compare one cycle after the probe, in the same window between update cycles in which the
  // lookup reads the banks. A table write granted in update cycle U reaches the tile in U + 1,
  // and the probe of cycle P reads the tile in P + 1, so the lookup sees the table writes granted
  // before P. Stash writes land at the end of their grant cycle, which is never P, so the entries
  // held in P + 1 are also exactly those granted before P.
  always_comb begin
    for (int unsigned index = 0; index < STASH_ENTRIES; index++) begin
      candidates_next[index].hit = probe_valid && entry_valid[index]
          && tuple_active[entry_tuple[index]]
          && rule_matches(
        entry_rule[index].key,
        entry_rule[index].range0,
        entry_rule[index].range1,
        key,
        tuples[entry_tuple[index]].mask,
        range_hit
      );
      candidates_next[index].prio = entry_rule[index].prio;
      candidates_next[index].rule_id = entry_rule[index].rule_id;
      candidates_next[index].action = entry_rule[index].action;
    end
  end

  // Hold the candidates until the bank rows have been compared
  always_ff @(posedge clk) begin
    candidates_q[0] <= candidates_next;
    for (int unsigned stage = 1; stage < ALIGN_STAGES; stage++) begin
      candidates_q[stage] <= candidates_q[stage-1];
    end
  end

  assign candidates = candidates_q[ALIGN_STAGES-1];

endmodule

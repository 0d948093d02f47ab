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

  logic                                                              write;
  logic           [STASH_ENTRIES-1:0]                                entry_valid;
  logic           [STASH_ENTRIES-1:0][ TUPLE_W-1:0]                  entry_tuple;
  logic           [STASH_ENTRIES-1:0][ACL_WAYS-1:0][ACL_INDEX_W-1:0] entry_bucket;
  acl_rule_t      [STASH_ENTRIES-1:0]                                entry_rule;
  acl_candidate_t [STASH_ENTRIES-1:0]                                candidates_next;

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
      entry_rule[stash.wr_index]   <= stash.wr_entry.rule;
    end
  end

  // Export contents
  always_comb begin
    for (int unsigned index = 0; index < STASH_ENTRIES; index++) begin
      stash.entries[index].valid  = entry_valid[index];
      stash.entries[index].tuple  = entry_tuple[index];
      stash.entries[index].bucket = entry_bucket[index];
      stash.entries[index].rule   = entry_rule[index];
    end
  end

  // The compare runs in cycle 4 on the registered probe, one cycle after the banks are read.
  // Writes land only at the end of an update cycle, which is never a lookup's cycle 3, so the
  // entries seen here are exactly those of cycle 3.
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

  always_ff @(posedge clk) begin
    candidates <= candidates_next;
  end

endmodule

// Stash identity, free entry and refill search

module fhd_aupd_stash_scan
  import fhd_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                start,
    input  logic         [      TUPLE_W-1:0]                    tuple,
    input  acl_key_t                                            key,
    input  range_ref_t                                          range0,
    input  range_ref_t                                          range1,
    input  logic         [     ACL_WAYS-1:0][  ACL_INDEX_W-1:0] bucket,
    input  stash_entry_t [STASH_ENTRIES-1:0]                    entries,
    output logic                                                out_valid,
    output logic                                                hit,
    output logic         [STASH_INDEX_W-1:0]                    hit_index,
    output logic                                                free_found,
    output logic         [STASH_INDEX_W-1:0]                    free_index,
    output logic         [     ACL_WAYS-1:0]                    refill_found,
    output logic         [     ACL_WAYS-1:0][STASH_INDEX_W-1:0] refill_index,
    output logic         [STASH_COUNT_W-1:0]                    used_count
);

  logic [STASH_ENTRIES-1:0]                    match_q;
  logic [STASH_ENTRIES-1:0]                    used_q;
  logic [     ACL_WAYS-1:0][STASH_ENTRIES-1:0] refill_q;
  logic                                        scan_valid_q;

  // Compare every entry against the rule identity and the candidate buckets
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < STASH_ENTRIES; i++) begin
      match_q[i] <= entries[i].valid && (entries[i].tuple == tuple) &&
          (entries[i].rule.key == key) && (entries[i].rule.range0 == range0) &&
          (entries[i].rule.range1 == range1);
      used_q[i] <= entries[i].valid;
      for (int unsigned way = 0; way < ACL_WAYS; way++) begin
        refill_q[way][i] <= entries[i].valid && (entries[i].tuple == tuple) &&
            (entries[i].bucket[way] == bucket[way]);
      end
    end
  end

  // Encode the lowest matching, free and refill entries
  logic [STASH_INDEX_W-1:0]                    hit_first;
  logic [STASH_INDEX_W-1:0]                    free_first;
  logic [     ACL_WAYS-1:0][STASH_INDEX_W-1:0] refill_first;

  always_comb begin
    hit_first = '0;
    free_first = '0;
    refill_first = '0;
    for (int unsigned i = STASH_ENTRIES; i > 0; i--) begin
      if (match_q[i-1]) begin
        hit_first = STASH_INDEX_W'(i - 1);
      end
      if (!used_q[i-1]) begin
        free_first = STASH_INDEX_W'(i - 1);
      end
      for (int unsigned way = 0; way < ACL_WAYS; way++) begin
        if (refill_q[way][i-1]) begin
          refill_first[way] = STASH_INDEX_W'(i - 1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    hit <= |match_q;
    hit_index <= hit_first;
    free_found <= !(&used_q);
    free_index <= free_first;
    for (int unsigned way = 0; way < ACL_WAYS; way++) begin
      refill_found[way] <= |refill_q[way];
    end
    refill_index <= refill_first;
  end

  // Count entries in use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_count <= '0;
    end else begin
      used_count <= STASH_COUNT_W'(unsigned'($countones(used_q)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_valid_q <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      scan_valid_q <= start;
      out_valid <= scan_valid_q;
    end
  end

endmodule

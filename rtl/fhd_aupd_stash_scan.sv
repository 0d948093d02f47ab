// Stash identity, free entry and refill search

module fhd_aupd_stash_scan
  import fhd_pkg::*;
(
    input  logic                                                               clk,
    input  logic                                                               rst_n,
    input  logic                                                               start,
    input  logic       [      TUPLE_W-1:0]                                     tuple,
    input  acl_key_t                                                           key,
    input  range_ref_t                                                         range0,
    input  range_ref_t                                                         range1,
    input  logic       [     ACL_WAYS-1:0][  ACL_INDEX_W-1:0]                  bucket,
    input  logic       [STASH_ENTRIES-1:0]                                     entry_valid,
    input  logic       [STASH_ENTRIES-1:0][      TUPLE_W-1:0]                  entry_tuple,
    input  logic       [STASH_ENTRIES-1:0][     ACL_WAYS-1:0][ACL_INDEX_W-1:0] entry_bucket,
    input  range_ref_t [STASH_ENTRIES-1:0]                                     entry_range0,
    input  range_ref_t [STASH_ENTRIES-1:0]                                     entry_range1,
    output logic                                                               read_req,
    output logic       [STASH_INDEX_W-1:0]                                     read_index,
    input  logic                                                               read_valid,
    input  acl_rule_t                                                          read_rule,
    input  logic       [STASH_INDEX_W-1:0]                                     refill_select,
    output logic                                                               out_valid,
    output logic                                                               hit,
    output logic       [STASH_INDEX_W-1:0]                                     hit_index,
    output logic                                                               free_found,
    output logic       [STASH_INDEX_W-1:0]                                     free_index,
    output logic       [     ACL_WAYS-1:0]                                     refill_found,
    output logic       [     ACL_WAYS-1:0][STASH_INDEX_W-1:0]                  refill_index,
    output logic       [STASH_COUNT_W-1:0]                                     used_count,
    output acl_rule_t                                                          entry_rule
);

  // The captured buckets follow the hash, which answers two cycles after the start
  localparam int unsigned BUCKET_DELAY = 3;

  typedef enum logic [1:0] {
    SCAN_IDLE,
    SCAN_CONFIRM,
    SCAN_FETCH
  } scan_state_e;

  logic        [     ACL_WAYS-1:0][STASH_ENTRIES-1:0] same_bucket;
  logic        [STASH_ENTRIES-1:0]                    same_tuple;
  logic        [STASH_ENTRIES-1:0]                    candidate;
  logic        [STASH_ENTRIES-1:0]                    used_q;
  logic        [     ACL_WAYS-1:0][STASH_ENTRIES-1:0] refill_q;
  logic        [ BUCKET_DELAY-1:0]                    start_q;
  scan_state_e                                        state_q;
  logic        [STASH_ENTRIES-1:0]                    pending_q;
  logic        [     ACL_WAYS-1:0]                    fetched_q;
  logic                                               read_req_q;
  logic        [STASH_INDEX_W-1:0]                    read_index_q;
  logic                                               read_fetch_q;
  logic                                               read_way_q;
  logic        [STASH_INDEX_W-1:0]                    answer_index_q;
  logic                                               answer_fetch_q;
  logic                                               answer_way_q;
  acl_rule_t   [     ACL_WAYS-1:0]                    refill_rule_q;
  logic        [STASH_INDEX_W-1:0]                    next_index;

  // Compare tuple, buckets and range references of every entry
  always_comb begin
    for (int unsigned i = 0; i < STASH_ENTRIES; i++) begin
      same_tuple[i] = entry_valid[i] && (entry_tuple[i] == tuple);
      for (int unsigned way = 0; way < ACL_WAYS; way++) begin
        same_bucket[way][i] = same_tuple[i] && (entry_bucket[i][way] == bucket[way]);
      end
      candidate[i] = same_bucket[0][i] && same_bucket[1][i] && (entry_range0[i] == range0)
          && (entry_range1[i] == range1);
    end
  end

  // Clear the sampled valid flags under reset. The count below reloads from them, and after a
  // reset of one cycle they would still hold the entries from before it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      used_q <= entry_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < STASH_ENTRIES; i++) begin
      for (int unsigned way = 0; way < ACL_WAYS; way++) begin
        refill_q[way][i] <= same_bucket[way][i];
      end
    end
  end

  // Encode the lowest free and refill entries
  logic [STASH_INDEX_W-1:0]                    free_first;
  logic [     ACL_WAYS-1:0][STASH_INDEX_W-1:0] refill_first;

  always_comb begin
    free_first   = '0;
    refill_first = '0;
    next_index   = '0;
    for (int unsigned i = STASH_ENTRIES; i > 0; i--) begin
      if (!used_q[i-1]) begin
        free_first = STASH_INDEX_W'(i - 1);
      end
      for (int unsigned way = 0; way < ACL_WAYS; way++) begin
        if (refill_q[way][i-1]) begin
          refill_first[way] = STASH_INDEX_W'(i - 1);
        end
      end
      if (pending_q[i-1]) begin
        next_index = STASH_INDEX_W'(i - 1);
      end
    end
  end

  always_ff @(posedge clk) begin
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

  // Follow each read to its answer, which the stash returns one cycle after the request
  always_ff @(posedge clk) begin
    answer_index_q <= read_index_q;
    answer_fetch_q <= read_fetch_q;
    answer_way_q   <= read_way_q;
  end

  logic                confirm_equal;
  logic [ACL_WAYS-1:0] refill_any;
  logic                fetch_way;
  logic                fetch_more;

  assign confirm_equal = read_valid && !answer_fetch_q && (read_rule.key == key);
  // Decide from the refill matches a cycle before their encoded indices settle, so that a
  // command with no refill entry finishes the scan as early as before
  always_comb begin
    for (int unsigned way = 0; way < ACL_WAYS; way++) begin
      refill_any[way] = |refill_q[way];
    end
  end

  assign fetch_more = |(refill_any & ~fetched_q);
  assign fetch_way  = !(refill_any[0] && !fetched_q[0]);

  // Confirm the candidates with the full key, one read per cycle. Only rules whose keys meet in
  // both buckets reach this step, so it is short except for keys built to collide. The stash
  // holds a rule at most once, so the first equal key ends it, and the answer to a read still
  // in flight then is ignored. Then read the rule that each way could refill, for a delete that
  // frees a slot there.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= '0;
      state_q <= SCAN_IDLE;
      pending_q <= '0;
      fetched_q <= '0;
      read_req_q <= 1'b0;
      read_fetch_q <= 1'b0;
      out_valid <= 1'b0;
      hit <= 1'b0;
    end else begin
      start_q <= {start_q[BUCKET_DELAY-2:0], start};
      out_valid <= 1'b0;
      read_req_q <= 1'b0;
      if (start) begin
        hit <= 1'b0;
      end

      case (state_q)
        SCAN_IDLE: begin
          if (start_q[BUCKET_DELAY-1]) begin
            pending_q <= candidate;
            fetched_q <= '0;
            state_q   <= SCAN_CONFIRM;
          end
        end

        SCAN_CONFIRM: begin
          if (confirm_equal || ((pending_q == '0) && !read_req_q)) begin
            if (confirm_equal) begin
              hit <= 1'b1;
              hit_index <= answer_index_q;
            end
            pending_q <= '0;
            if (refill_any != '0) begin
              state_q <= SCAN_FETCH;
            end else begin
              out_valid <= 1'b1;
              state_q   <= SCAN_IDLE;
            end
          end else if (pending_q != '0) begin
            read_req_q <= 1'b1;
            read_index_q <= next_index;
            read_fetch_q <= 1'b0;
            pending_q[next_index] <= 1'b0;
          end
        end

        SCAN_FETCH: begin
          if (fetch_more) begin
            read_req_q <= 1'b1;
            read_index_q <= refill_index[fetch_way];
            read_fetch_q <= 1'b1;
            read_way_q <= fetch_way;
            fetched_q[fetch_way] <= 1'b1;
          end else if (!read_req_q) begin
            out_valid <= 1'b1;
            state_q   <= SCAN_IDLE;
          end
        end

        default: begin
          state_q <= SCAN_IDLE;
        end
      endcase
    end
  end

  assign read_req   = read_req_q;
  assign read_index = read_index_q;

  // Keep the rule each way could refill
  always_ff @(posedge clk) begin
    if (read_valid && answer_fetch_q) begin
      refill_rule_q[answer_way_q] <= read_rule;
    end
  end

  // Give the selected refill entry's rule from the way that names it. When both ways name
  // one entry, both copies hold its rule.
  assign entry_rule = (refill_found[1] && (refill_select == refill_index[1])) ?
      refill_rule_q[1] : refill_rule_q[0];

endmodule

// ACL stash

module fhd_acl_stash
  import fhd_pkg::*;
  import fhd_acl_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           fhd_slot_if.unit                     slot,
           fhd_stash_if.acl                     stash,
    input  logic                                probe_valid,
    input  acl_key_t                            key,
    input  logic            [   ACL_TUPLES-1:0] tuple_active,
    input  logic            [       RANGES-1:0] range_hit,
    output acl_candidate_t  [STASH_WINNERS-1:0] candidates
);

  localparam logic [PHASE_W-1:0] PHASE_BEFORE_UPDATE = update_phase(OFS_PROBE + SLOT_PERIOD - 1);
  localparam logic [SWEEP_ROW_W-1:0] LAST_SWEEP_ROW = SWEEP_ROW_W'(SWEEP_ROWS - 1);
  localparam int unsigned TUPLE_CODES = 1 << TUPLE_W;

  logic                                                              sweep_next;
  logic                                                              update_cycle;
  logic                                                              write;
  logic           [STASH_ENTRIES-1:0]                                entry_valid;
  logic           [STASH_ENTRIES-1:0][ TUPLE_W-1:0]                  entry_tuple;
  logic           [STASH_ENTRIES-1:0][ACL_WAYS-1:0][ACL_INDEX_W-1:0] entry_bucket;
  acl_key_t       [STASH_ENTRIES-1:0]                                entry_mask;
  acl_rule_t      [STASH_ENTRIES-1:0]                                entry_rule;
  logic           [  TUPLE_CODES-1:0]                                active_code;
  acl_candidate_t [ STASH_LEAVES-1:0]                                leaves;
  acl_candidate_t [ STASH_LEAVES-1:0]                                leaves_q;
  logic                                                              read_valid_q;
  acl_rule_t                                                         read_rule_q;

  // Decide the ACL banks' update cycle one cycle ahead, as the banks do. The slot broadcast
  // crosses the whole block and the write enable reaches every entry, so the broadcast only
  // feeds this register.
  assign sweep_next = slot.sweep && (slot.sweep_row != LAST_SWEEP_ROW);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_cycle <= 1'b0;
    end else begin
      update_cycle <= (slot.phase == PHASE_BEFORE_UPDATE) && !sweep_next;
    end
  end

  // Grant writes in the update cycle
  assign write = stash.wr_req && update_cycle;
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

  // Read one rule for the update engine. The engine never reads an entry in the cycle that
  // entry is written, so the registered rule is the entry as it stands.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= stash.rd_req;
    end
  end

  always_ff @(posedge clk) begin
    if (stash.rd_req) begin
      read_rule_q <= entry_rule[stash.rd_index];
    end
  end

  assign stash.rd_valid = read_valid_q;
  assign stash.rd_rule  = read_rule_q;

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
  // held in P + 1 are also exactly those granted before P. Every entry field the later stages
  // need is registered here, because the entries may change in P + 1.
  assign active_code = TUPLE_CODES'(tuple_active);

  always_comb begin
    leaves = '0;
    for (int unsigned index = 0; index < STASH_ENTRIES; index++) begin
      leaves[index].hit = probe_valid && entry_valid[index] && active_code[entry_tuple[index]]
          && rule_matches(
        entry_rule[index].key,
        entry_rule[index].range0,
        entry_rule[index].range1,
        key,
        entry_mask[index],
        range_hit
      );
      leaves[index].prio = entry_rule[index].prio;
      leaves[index].rule_id = entry_rule[index].rule_id;
      leaves[index].action = entry_rule[index].action;
    end
  end

  always_ff @(posedge clk) begin
    leaves_q <= leaves;
  end

  // Reduce the entries to a few winners while the bank rows are read and compared
  if (STASH_STAGES == 0) begin : g_no_reduce
    assign candidates = leaves_q;
  end else begin : g_reduce
    for (genvar stage = 0; stage < STASH_STAGES; stage++) begin : g_stage
      localparam int unsigned STAGE_LEVELS = stash_stage_levels(stage);
      localparam int unsigned IN_W = STASH_LEAVES >> stash_levels_before(stage);
      localparam int unsigned OUT_W = IN_W >> STAGE_LEVELS;

      acl_candidate_t [ IN_W-1:0] stage_in;
      acl_candidate_t [ IN_W-1:0] work;
      acl_candidate_t [OUT_W-1:0] stage_q;

      if (stage == 0) begin : g_first
        assign stage_in = leaves_q;
      end else begin : g_next
        assign stage_in = g_stage[stage-1].stage_q;
      end

      // Pick pairwise in place, each level halving the list
      always_comb begin
        work = stage_in;
        for (int unsigned level = 0; level < STAGE_LEVELS; level++) begin
          for (int unsigned index = 0; index < (IN_W >> (level + 1)); index++) begin
            work[index] = pick_candidate(work[2*index], work[2*index+1]);
          end
        end
      end

      always_ff @(posedge clk) begin
        stage_q <= work[OUT_W-1:0];
      end
    end

    assign candidates = g_stage[STASH_STAGES-1].stage_q;
  end

endmodule

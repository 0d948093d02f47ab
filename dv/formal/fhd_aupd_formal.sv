// ACL rule findability proof harness

module fhd_aupd_formal
  import fhd_pkg::*;
  import fhd_aupd_pkg::*;
#(
    parameter int unsigned SCENARIO = 0,
    // Check the engine and the table whenever the engine is idle
    parameter bit CHECK_IDLE = 1'b0,
    // Give every rule zero range references, rule ID, priority and action, so that a rule is
    // its key alone
    parameter bit KEY_ONLY = 1'b0,
    // Offer no command after the first is accepted
    parameter bit ONE_COMMAND = 1'b0
) (
    input logic                                                         clk,
    input logic                                                         new_valid,
    input logic                                                         new_delete,
    input acl_rule_t                                                    new_rule,
    input logic                                                         fence_open,
    input logic                                                         update_cycle,
    input acl_rule_t                                                    pick_rule,
    input acl_rule_t                                                    plan_rule,
    input logic      [     ACL_WAYS-1:0][ACL_ROWS-1:0][ACL_SLOTS-1:0] start_valid,
    input acl_rule_t [     ACL_WAYS-1:0][ACL_ROWS-1:0][ACL_SLOTS-1:0] start_rule,
    input logic      [STASH_ENTRIES-1:0]                              start_stash_valid,
    input acl_rule_t [STASH_ENTRIES-1:0]                              start_stash_rule
);

  localparam int unsigned RULE_SLOTS = ACL_WAYS * ACL_ROWS * ACL_SLOTS;
  localparam int unsigned IDENTITIES = RULE_SLOTS + STASH_ENTRIES;
  localparam int unsigned SCALED_W = HASH_W + 3;

  // Starting tables and first commands, chosen by the .sby file
  localparam int unsigned SCENARIO_ANY = 0;
  localparam int unsigned SCENARIO_MOVE = 1;
  localparam int unsigned SCENARIO_SPILL = 2;

  typedef logic [HASH_W-1:0][ACL_KEY_W-1:0] matrix_t;

  // Tuple 0 matches on DSCP alone, so its rules have 64 keys
  localparam acl_key_t MASK = '{dscp: '1, default: '0};

  localparam matrix_t WAY_MATRIX[ACL_WAYS] = '{fhd_h3_pkg::H3_ACL_WAY0, fhd_h3_pkg::H3_ACL_WAY1};

  // Rule identity: masked key and both range references
  typedef struct packed {
    acl_key_t   key;
    range_ref_t range0;
    range_ref_t range1;
  } identity_t;

  // Row of a way under the published H3 hash, computed here from the matrices alone
  function automatic logic [ACL_INDEX_W-1:0] bucket_of(input acl_key_t key, input int unsigned way);
    logic [  HASH_W-1:0] hash;
    logic [SCALED_W-1:0] scaled;
    for (int unsigned j = 0; j < HASH_W; j++) begin
      hash[j] = ^(key & WAY_MATRIX[way][j]);
    end
    scaled = SCALED_W'(hash) * SCALED_W'(BUCKET_MULTIPLIER);
    return ACL_INDEX_W'(scaled >> ACL_BUCKET_SHIFT);
  endfunction

  function automatic acl_key_t narrow_key(input acl_key_t key);
    acl_key_t narrow;
    narrow = key;
    narrow.src[ADDR_W-1:V4_ADDR_W] = '0;
    narrow.dst[ADDR_W-1:V4_ADDR_W] = '0;
    return narrow;
  endfunction

  function automatic identity_t identity_of(input acl_rule_t rule);
    return '{key: rule.key, range0: rule.range0, range1: rule.range1};
  endfunction

  fhd_cmd_if cmd ();
  fhd_cfg_if cfg ();
  fhd_stash_if stash ();
  fhd_stat_if stat ();
  fhd_bank_if #(
      .ADDR_W(ACL_INDEX_W),
      .DATA_W(ACL_ROW_W)
  ) acl_port[ACL_BANKS] ();
  fhd_bank_if #(
      .ADDR_W(HOST_INDEX_W),
      .DATA_W(HOST_ROW_W)
  ) host_port[HOST_WAYS] ();

  logic past_valid = 1'b0;
  logic rst_n;

  fhd_aupd u_aupd (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd),
      .cfg(cfg),
      .acl_port(acl_port),
      .host_port(host_port),
      .stash(stash),
      .stat(stat)
  );

  // Start in reset
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  assign rst_n = past_valid;

  // Configure tuple 0 alone, as IPv4
  assign cfg.tuples[0] = '{valid: 1'b1, family: FAMILY_V4, mask: MASK};
  for (genvar t = 1; t < ACL_TUPLES; t++) begin : g_idle_tuple
    assign cfg.tuples[t] = '0;
  end
  assign cfg.ranges = '0;

  // Issue ACL inserts and deletes on tuple 0
  cmd_t      new_cmd;
  acl_rule_t new_masked;
  logic      accepted;

  always_comb begin
    new_cmd = '0;
    new_cmd.opcode = new_delete ? OP_ACL_DELETE : OP_ACL_INSERT;
    new_cmd.family = FAMILY_V4;
    new_cmd.tuple = '0;
    new_cmd.rule = new_rule;
    new_masked = new_rule;
    new_masked.key = narrow_key(new_rule.key) & MASK;
  end

  assign cmd.valid = new_valid;
  assign cmd.cmd = new_cmd;
  assign cmd.fence_open = fence_open;
  assign accepted = new_valid && cmd.ready;

  // Build the starting table from rules with their keys masked, each stash entry with its own
  // buckets and mask copy
  acl_rule_t    [     ACL_WAYS-1:0][ACL_ROWS-1:0][ACL_SLOTS-1:0] start_masked;
  acl_row_t     [     ACL_WAYS-1:0][ACL_ROWS-1:0]                start_row;
  stash_entry_t [STASH_ENTRIES-1:0]                              start_stash;
  acl_rule_t                                                     pick_masked;

  always_comb begin
    for (int unsigned w = 0; w < ACL_WAYS; w++) begin
      for (int unsigned r = 0; r < ACL_ROWS; r++) begin
        for (int unsigned s = 0; s < ACL_SLOTS; s++) begin
          start_masked[w][r][s] = start_rule[w][r][s];
          start_masked[w][r][s].key = start_rule[w][r][s].key & MASK;
          start_row[w][r][s] = '{
              valid: start_valid[w][r][s],
              payload: pack_v4_rule(start_masked[w][r][s])
          };
        end
      end
    end
    for (int unsigned e = 0; e < STASH_ENTRIES; e++) begin
      start_stash[e].valid = start_stash_valid[e];
      start_stash[e].tuple = '0;
      start_stash[e].mask = MASK;
      start_stash[e].rule = start_stash_rule[e];
      start_stash[e].rule.key = start_stash_rule[e].key & MASK;
      for (int unsigned w = 0; w < ACL_WAYS; w++) begin
        start_stash[e].bucket[w] = bucket_of(start_stash[e].rule.key, w);
      end
    end
    pick_masked = pick_rule;
    pick_masked.key = pick_rule.key & MASK;
  end

  // Grant the ACL banks and the stash together in any cycle the solver picks as an update cycle
  logic grant;

  assign grant = rst_n && update_cycle;

  // Model both banks of tuple 0 whole
  acl_row_t [ACL_WAYS-1:0][ACL_ROWS-1:0]                  row_q;
  logic     [ACL_WAYS-1:0]                                write_ack;
  logic     [ACL_WAYS-1:0]                                read_ack;
  logic     [ACL_WAYS-1:0]                                in_flight;
  logic     [ACL_WAYS-1:0]                                in_bank;
  logic     [ACL_WAYS-1:0][ LAT_ACL-1:0]                  read_valid_q;
  logic     [ACL_WAYS-1:0][ LAT_ACL-1:0][ACL_INDEX_W-1:0] read_addr_q;

  for (genvar w = 0; w < ACL_WAYS; w++) begin : g_way
    assign acl_port[w].ack = acl_port[w].req && grant;
    assign write_ack[w] = acl_port[w].ack && acl_port[w].we;
    assign read_ack[w] = acl_port[w].ack && !acl_port[w].we;
    assign in_bank[w] = 32'(acl_port[w].addr) < ACL_ROWS;

    // Write the addressed row
    always_ff @(posedge clk) begin
      if (!past_valid) begin
        row_q[w] <= start_row[w];
      end else if (write_ack[w]) begin
        for (int unsigned r = 0; r < ACL_ROWS; r++) begin
          if (32'(acl_port[w].addr) == r) begin
            row_q[w][r] <= acl_port[w].wdata;
          end
        end
      end
    end

    // Return read data at the memory's latency. The row is taken when the data returns, which
    // is exact because the engine writes no bank while a read of it is in flight.
    always_ff @(posedge clk) begin
      if (!past_valid) begin
        read_valid_q[w] <= '0;
      end else begin
        read_valid_q[w] <= {read_valid_q[w][LAT_ACL-2:0], read_ack[w]};
      end
      read_addr_q[w] <= {read_addr_q[w][LAT_ACL-2:0], acl_port[w].addr};
    end

    assign in_flight[w] = read_valid_q[w][LAT_ACL-2:0] != '0;
    assign acl_port[w].rvalid = read_valid_q[w][LAT_ACL-1];
    assign acl_port[w].rdata = row_q[w][ACL_ROW_SELECT_W'(read_addr_q[w][LAT_ACL-1])];
  end

  // Leave the other tuple's banks and the host table idle
  logic [ACL_BANKS-1:0] other_acl_request;
  logic [HOST_WAYS-1:0] host_request;
  logic                 other_request;

  for (genvar b = 0; b < ACL_WAYS; b++) begin : g_own_bank
    assign other_acl_request[b] = 1'b0;
  end

  for (genvar b = ACL_WAYS; b < ACL_BANKS; b++) begin : g_other_bank
    assign other_acl_request[b] = acl_port[b].req;
    assign acl_port[b].ack = 1'b0;
    assign acl_port[b].rvalid = 1'b0;
    assign acl_port[b].rdata = '0;
  end

  for (genvar w = 0; w < HOST_WAYS; w++) begin : g_host_way
    assign host_request[w] = host_port[w].req;
    assign host_port[w].ack = 1'b0;
    assign host_port[w].rvalid = 1'b0;
    assign host_port[w].rdata = '0;
  end

  assign other_request = (other_acl_request != '0) || (host_request != '0);

  // Model the whole stash
  stash_entry_t [STASH_ENTRIES-1:0] stash_q;
  logic                             stash_ack;

  assign stash_ack = stash.wr_req && grant;
  assign stash.wr_ack = stash_ack;
  assign stash.entries = stash_q;

  always_ff @(posedge clk) begin
    if (!past_valid) begin
      stash_q <= start_stash;
    end else if (stash_ack) begin
      stash_q[stash.wr_index] <= stash.wr_entry;
    end
  end

  // Return a read rule in the next cycle, as it stands before any write of this cycle
  logic      stash_read_valid_q;
  acl_rule_t stash_read_rule_q;

  always_ff @(posedge clk) begin
    if (!past_valid) begin
      stash_read_valid_q <= 1'b0;
    end else begin
      stash_read_valid_q <= stash.rd_req;
    end
    if (stash.rd_req) begin
      stash_read_rule_q <= stash_q[stash.rd_index].rule;
    end
  end

  assign stash.rd_valid = stash_read_valid_q;
  assign stash.rd_rule  = stash_read_rule_q;

  // Start from a consistent table: every valid slot in its own bucket, no rule twice, and every
  // free bit of the engine in agreement with its row
  identity_t [IDENTITIES-1:0] start_identity;
  logic      [IDENTITIES-1:0] start_used;
  logic                       start_rows_placed;
  logic                       start_unique;
  logic                       start_free_agrees;
  logic                       start_consistent;

  always_comb begin
    int unsigned index;
    start_rows_placed = 1'b1;
    index = 0;
    for (int unsigned w = 0; w < ACL_WAYS; w++) begin
      for (int unsigned r = 0; r < ACL_ROWS; r++) begin
        for (int unsigned s = 0; s < ACL_SLOTS; s++) begin
          start_identity[index] = identity_of(start_masked[w][r][s]);
          start_used[index] = start_valid[w][r][s];
          if (start_used[index] && (32'(bucket_of(start_masked[w][r][s].key, w)) != r)) begin
            start_rows_placed = 1'b0;
          end
          index++;
        end
      end
    end
    for (int unsigned e = 0; e < STASH_ENTRIES; e++) begin
      start_identity[index] = identity_of(start_stash[e].rule);
      start_used[index] = start_stash[e].valid;
      index++;
    end

    start_unique = 1'b1;
    for (int unsigned first = 0; first < IDENTITIES; first++) begin
      for (int unsigned second = 0; second < first; second++) begin
        if (start_used[first] && start_used[second]
            && (start_identity[first] == start_identity[second])) begin
          start_unique = 1'b0;
        end
      end
    end

    start_free_agrees = 1'b1;
    for (int unsigned b = 0; b < ACL_BANKS; b++) begin
      for (int unsigned r = 0; r < ACL_ROWS; r++) begin
        logic full;
        full = (b < ACL_WAYS) && (start_valid[b%ACL_WAYS][r] == '1);
        if (u_aupd.acl_free[b][r] != !full) begin
          start_free_agrees = 1'b0;
        end
      end
    end

    start_consistent = start_rows_placed && start_unique && start_free_agrees;
  end

  a_start_consistent :
  assume property (@(posedge clk) past_valid || start_consistent);

  // Clear every field but the key
  if (KEY_ONLY) begin : g_key_only
    function automatic logic key_only(input acl_rule_t rule);
      return (rule.range0 == '0) && (rule.range1 == '0) && (rule.rule_id == '0)
          && (rule.prio == '0) && (rule.action == '0);
    endfunction

    logic start_key_only;

    always_comb begin
      start_key_only = key_only(pick_rule) && key_only(plan_rule);
      for (int unsigned w = 0; w < ACL_WAYS; w++) begin
        for (int unsigned r = 0; r < ACL_ROWS; r++) begin
          for (int unsigned s = 0; s < ACL_SLOTS; s++) begin
            start_key_only &= key_only(start_rule[w][r][s]);
          end
        end
      end
      for (int unsigned e = 0; e < STASH_ENTRIES; e++) begin
        start_key_only &= key_only(start_stash_rule[e]);
      end
    end

    a_start_key_only :
    assume property (@(posedge clk) past_valid || start_key_only);
    a_command_key_only :
    assume property (@(posedge clk) key_only(new_rule));
  end

  // Follow one rule picked at the start, from the start if it is in the table then, or from
  // the completion of its insert, until a delete of it is accepted
  acl_rule_t                                 chosen;
  logic      [ACL_WAYS-1:0][ACL_INDEX_W-1:0] chosen_bucket;
  logic                                      following;
  logic                                      released;
  logic                                      inserting_chosen;
  logic                                      inserted;
  logic      [ACL_WAYS-1:0]                  seen_way;
  logic      [ACL_WAYS-1:0]                  in_way;
  logic                                      in_stash;
  logic                                      present;
  logic                                      start_present;

  always_comb begin
    start_present = 1'b0;
    for (int unsigned w = 0; w < ACL_WAYS; w++) begin
      for (int unsigned r = 0; r < ACL_ROWS; r++) begin
        for (int unsigned s = 0; s < ACL_SLOTS; s++) begin
          if (start_valid[w][r][s] && (32'(bucket_of(pick_masked.key, w)) == r)
              && (start_masked[w][r][s] == pick_masked)) begin
            start_present = 1'b1;
          end
        end
      end
    end
    for (int unsigned e = 0; e < STASH_ENTRIES; e++) begin
      if (start_stash[e].valid && (start_stash[e].rule == pick_masked)) begin
        start_present = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!past_valid) begin
      chosen <= pick_masked;
      chosen_bucket[0] <= bucket_of(pick_masked.key, 0);
      chosen_bucket[1] <= bucket_of(pick_masked.key, 1);
      following <= start_present;
      released <= 1'b0;
      inserting_chosen <= 1'b0;
      inserted <= 1'b0;
      seen_way <= '0;
    end else begin
      if (accepted) begin
        inserting_chosen <= !new_delete && (new_masked == chosen);
      end
      if (accepted && new_delete && (identity_of(new_masked) == identity_of(chosen))) begin
        released <= 1'b1;
      end
      if (cmd.done && (cmd.status == ST_OK) && inserting_chosen) begin
        following <= 1'b1;
        inserted  <= 1'b1;
      end
      if (following && !released) begin
        seen_way <= seen_way | in_way;
      end
    end
  end

  // Look for the rule in its two buckets and in the stash, as a lookup between two update
  // cycles sees them
  always_comb begin
    for (int unsigned w = 0; w < ACL_WAYS; w++) begin
      in_way[w] = 1'b0;
      for (int unsigned s = 0; s < ACL_SLOTS; s++) begin
        if (row_q[w][ACL_ROW_SELECT_W'(chosen_bucket[w])][s].valid
            && (row_q[w][ACL_ROW_SELECT_W'(chosen_bucket[w])][s].payload == pack_v4_rule(
                chosen
            ))) begin
          in_way[w] = 1'b1;
        end
      end
    end
    in_stash = 1'b0;
    for (int unsigned e = 0; e < STASH_ENTRIES; e++) begin
      if (stash_q[e].valid && (stash_q[e].tuple == '0) && (stash_q[e].mask == MASK)
          && (stash_q[e].rule == chosen)) begin
        in_stash = 1'b1;
      end
    end
    present = (in_way != '0) || in_stash;
  end

  // Narrow the start for the move and spill scenarios. The table checks run on the inputs of
  // the reset cycle, because the starting table is loaded from them then and never again.
  acl_rule_t                                 plan_masked;
  acl_rule_t                                 planned;
  logic      [ACL_WAYS-1:0][ACL_INDEX_W-1:0] pick_bucket;
  logic      [ACL_WAYS-1:0][ACL_INDEX_W-1:0] plan_bucket;
  logic                                      pick_in_way0;
  logic                                      pick_known;
  logic                                      plan_known;
  logic                                      others_stuck;
  logic                                      pair_closed;
  logic                                      move_start;
  logic                                      spill_start;
  logic                                      scenario_start;
  logic                                      first_taken;
  logic                                      first_command;
  logic                                      scenario_command;

  always_comb begin
    plan_masked = plan_rule;
    plan_masked.key = plan_rule.key & MASK;
    for (int unsigned w = 0; w < ACL_WAYS; w++) begin
      pick_bucket[w] = bucket_of(pick_masked.key, w);
      plan_bucket[w] = bucket_of(plan_masked.key, w);
    end

    // Find the followed rule in way 0 of the starting table
    pick_in_way0 = 1'b0;
    for (int unsigned s = 0; s < ACL_SLOTS; s++) begin
      if (start_valid[0][pick_bucket[0]][s]
          && (start_masked[0][pick_bucket[0]][s] == pick_masked)) begin
        pick_in_way0 = 1'b1;
      end
    end

    // Compare identities against every starting rule
    pick_known = 1'b0;
    plan_known = 1'b0;
    for (int unsigned index = 0; index < IDENTITIES; index++) begin
      if (start_used[index] && (start_identity[index] == identity_of(pick_masked))) begin
        pick_known = 1'b1;
      end
      if (start_used[index] && (start_identity[index] == identity_of(plan_masked))) begin
        plan_known = 1'b1;
      end
    end

    // Leave every rule of the new rule's buckets, bar the followed one, no free other bucket
    others_stuck = 1'b1;
    for (int unsigned w = 0; w < ACL_WAYS; w++) begin
      for (int unsigned s = 0; s < ACL_SLOTS; s++) begin
        acl_rule_t occupant;
        occupant = start_masked[w][plan_bucket[w]][s];
        if (start_valid[w][plan_bucket[w]][s] && (occupant != pick_masked)
            && (start_valid[1-w][bucket_of(occupant.key, 1 - w)] != '1)) begin
          others_stuck = 1'b0;
        end
      end
    end

    // Keep every rule of the followed rule's buckets inside that bucket pair
    pair_closed = 1'b1;
    for (int unsigned w = 0; w < ACL_WAYS; w++) begin
      for (int unsigned s = 0; s < ACL_SLOTS; s++) begin
        acl_rule_t occupant;
        occupant = start_masked[w][pick_bucket[w]][s];
        if (start_valid[w][pick_bucket[w]][s]
            && (bucket_of(occupant.key, 1 - w) != pick_bucket[1-w])) begin
          pair_closed = 1'b0;
        end
      end
    end

    move_start = pick_in_way0 && (start_valid[0][pick_bucket[0]] == '1)
        && (start_valid[1][pick_bucket[1]] != '1) && (plan_bucket[0] == pick_bucket[0])
        && (start_valid[1][plan_bucket[1]] == '1) && !plan_known && others_stuck;
    spill_start = (plan_masked == pick_masked) && !pick_known
        && (start_valid[0][pick_bucket[0]] == '1) && (start_valid[1][pick_bucket[1]] == '1)
        && pair_closed && (start_stash_valid != '1);

    case (SCENARIO)
      SCENARIO_MOVE:  scenario_start = move_start;
      SCENARIO_SPILL: scenario_start = spill_start;
      default:        scenario_start = 1'b1;
    endcase
  end

  // Hold the planned rule for the first command
  always_ff @(posedge clk) begin
    if (!past_valid) begin
      planned     <= plan_masked;
      first_taken <= 1'b0;
    end else if (accepted) begin
      first_taken <= 1'b1;
    end
  end

  assign first_command = past_valid && accepted && !first_taken;

  // Offer a command in every cycle, or only until the first is taken. The engine raises no
  // request while idle and the table changes only through requests, so a gap between
  // commands only delays what follows.
  logic offering;

  assign offering = !ONE_COMMAND || !first_taken;

  a_back_to_back :
  assume property (@(posedge clk) new_valid == offering);

  assign scenario_command = (SCENARIO == SCENARIO_ANY) || (!new_delete && (new_masked == planned));

  a_scenario_start :
  assume property (@(posedge clk) past_valid || scenario_start);

  a_scenario_command :
  assume property (@(posedge clk) !first_command || scenario_command);

  a_findable :
  assert property (@(posedge clk) !past_valid || !following || released || present);

  // Reach a whole move of the rule from one way to the other
  c_moved :
  cover property (@(posedge clk) past_valid && following && !released
      && ((seen_way[0] && (in_way == 2'b10)) || (seen_way[1] && (in_way == 2'b01))));

  // Reach a spill of the rule into the stash by its own insert
  c_spilled :
  cover property (@(posedge clk) past_valid && following && !released && inserted && in_stash);

  // Reach a refill of the rule from the stash, with the rule in the table and the stash at once
  c_refilled :
  cover property (@(posedge clk) past_valid && following && !released && in_stash && (in_way != '0));

  // Touch only tuple 0's banks and rows, and no configuration
  a_tuple_only :
  assert property (@(posedge clk) !past_valid || !other_request);
  a_row_in_bank :
  assert property (@(posedge clk) !past_valid || ((write_ack | read_ack) & ~in_bank) == '0);
  a_read_settled :
  assert property (@(posedge clk) !past_valid || ((write_ack & in_flight) == '0));
  a_no_config :
  assert property (@(posedge clk) !past_valid || (!cfg.tuple_we && !cfg.range_we));

  // Check at idle that nothing of the last command is left and that the table is consistent,
  // as the starting table is
  if (CHECK_IDLE) begin : g_idle
    logic idle;

    assign idle = (u_aupd.state == S_IDLE);

    // Check that nothing of the last command is left in the engine or the banks. The stash
    // search's idle state is its first, as its enum names are not visible from here.
    logic quiet;

    assign quiet = (u_aupd.u_seq.acl_hash_start_q == 1'b0)
        && (u_aupd.u_seq.host_hash_start_q == 1'b0)
        && (u_aupd.u_seq.acl_read_pending_q == '0) && (u_aupd.u_seq.acl_outstanding_q == '0)
        && (u_aupd.u_seq.acl_write_pending_q == '0) && (u_aupd.u_seq.host_read_pending_q == '0)
        && (u_aupd.u_seq.host_outstanding_q == '0) && (u_aupd.u_seq.host_write_pending_q == '0)
        && !u_aupd.u_seq.stash_pending_q && !u_aupd.u_seq.publishing_q
        && !u_aupd.u_seq.publish_q && (u_aupd.u_seq.acl_search_q == '0)
        && (u_aupd.u_seq.host_search_q == '0)
        && !u_aupd.u_seq.refill_q && !u_aupd.u_path.u_search.active_q
        && (u_aupd.u_path.u_search.requested_q == '0)
        && (u_aupd.u_path.u_search.outstanding_q == '0)
        && (u_aupd.u_path.u_search.arrived_q == '0) && (u_aupd.u_stash_scan.start_q == '0)
        && (u_aupd.u_stash_scan.state_q == '0)
        && !u_aupd.u_stash_scan.read_req_q && !u_aupd.u_stash_scan.out_valid
        && !u_aupd.u_acl_hash.hash_valid_q && !u_aupd.u_acl_hash.out_valid
        && !u_aupd.u_host_hash.hash_valid_q && !u_aupd.u_host_hash.out_valid
        && (read_valid_q == '0) && !stash_read_valid_q;

    // Check the table as a lookup sees it: every rule masked and in its own bucket or in a
    // stash entry that names its buckets, no rule twice, and the free map in step with the rows
    identity_t [IDENTITIES-1:0] identity;
    logic      [IDENTITIES-1:0] used;
    logic                       placed;
    logic                       distinct;
    logic                       free_agrees;
    logic                       consistent;

    always_comb begin
      int unsigned index;
      placed = 1'b1;
      index  = 0;
      for (int unsigned w = 0; w < ACL_WAYS; w++) begin
        for (int unsigned r = 0; r < ACL_ROWS; r++) begin
          for (int unsigned s = 0; s < ACL_SLOTS; s++) begin
            acl_rule_t stored;
            stored = unpack_v4_rule(row_q[w][r][s].payload);
            identity[index] = identity_of(stored);
            used[index] = row_q[w][r][s].valid;
            if (used[index] && ((32'(bucket_of(stored.key, w)) != r)
                || ((stored.key & MASK) != stored.key))) begin
              placed = 1'b0;
            end
            index++;
          end
        end
      end
      for (int unsigned e = 0; e < STASH_ENTRIES; e++) begin
        identity[index] = identity_of(stash_q[e].rule);
        used[index] = stash_q[e].valid;
        if (used[index] && ((stash_q[e].tuple != '0) || (stash_q[e].mask != MASK)
            || ((stash_q[e].rule.key & MASK) != stash_q[e].rule.key))) begin
          placed = 1'b0;
        end
        for (int unsigned w = 0; w < ACL_WAYS; w++) begin
          if (used[index] && (stash_q[e].bucket[w] != bucket_of(stash_q[e].rule.key, w))) begin
            placed = 1'b0;
          end
        end
        index++;
      end

      distinct = 1'b1;
      for (int unsigned first = 0; first < IDENTITIES; first++) begin
        for (int unsigned second = 0; second < first; second++) begin
          if (used[first] && used[second] && (identity[first] == identity[second])) begin
            distinct = 1'b0;
          end
        end
      end

      free_agrees = 1'b1;
      for (int unsigned b = 0; b < ACL_BANKS; b++) begin
        for (int unsigned r = 0; r < ACL_ROWS; r++) begin
          logic full;
          full = (b < ACL_WAYS) && row_q[b%ACL_WAYS][r][0].valid && row_q[b%ACL_WAYS][r][1].valid;
          if (u_aupd.acl_free[b][r] != !full) begin
            free_agrees = 1'b0;
          end
        end
      end

      consistent = placed && distinct && free_agrees;
    end

    a_idle_quiet :
    assert property (@(posedge clk) !past_valid || !idle || quiet);

    a_idle_consistent :
    assert property (@(posedge clk) !past_valid || !idle || consistent);

    a_chosen_buckets :
    assert property (@(posedge clk) !past_valid || ((chosen.key & MASK) == chosen.key
        && (chosen_bucket[0] == bucket_of(chosen.key, 0))
        && (chosen_bucket[1] == bucket_of(chosen.key, 1))));
  end

endmodule

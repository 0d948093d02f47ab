// ACL and host row capture and write-row builder

module fhd_aupd_rows
  import fhd_pkg::*;
  import fhd_aupd_pkg::*;
(
    input  logic                                               clk,
    input  aupd_state_e                                        state,
    input  cmd_t                                               cmd_in,
    input  tuple_cfg_t  [   ACL_TUPLES-1:0]                    tuples,
    input  logic                                               rule_family_bad,
    input  logic                                               mask_bad,
    input  logic                                               mask_busy,
    input  logic        [     ACL_WAYS-1:0][  ACL_INDEX_W-1:0] acl_hash_bucket,
    input  logic        [    HOST_WAYS-1:0][ HOST_INDEX_W-1:0] host_hash_bucket,
    input  logic                                               scan_hit,
    input  logic        [STASH_INDEX_W-1:0]                    scan_hit_index,
    input  logic                                               scan_free_found,
    input  logic        [STASH_INDEX_W-1:0]                    scan_free_index,
    input  logic        [     ACL_WAYS-1:0]                    refill_found,
    input  logic        [     ACL_WAYS-1:0][STASH_INDEX_W-1:0] refill_index,
    input  acl_rule_t                                          stash_rule,
    input  logic        [    ACL_BANKS-1:0]                    acl_rvalid,
    input  acl_row_t    [    ACL_BANKS-1:0]                    acl_rdata,
    input  logic        [    HOST_WAYS-1:0]                    host_rvalid,
    input  host_row_t   [    HOST_WAYS-1:0]                    host_rdata,
    input  logic                                               search_finished,
    input  logic                                               search_found,
    input  logic        [      MOVES_W-1:0]                    search_moves,
    input  logic                                               path_way,
    input  logic                                               path_slot,
    input  logic                                               path_root,
    input  logic                                               path_leaf,
    input  logic                                               source_slot,
    output cmd_t                                               cmd,
    output aupd_op_t                                           op,
    output logic                                               wide,
    output acl_rule_t                                          rule,
    output logic        [    ACL_BANKS-1:0]                    acl_target,
    output status_e                                            status,
    output logic        [     DETAIL_W-1:0]                    detail,
    output logic        [     ACL_WAYS-1:0][  ACL_INDEX_W-1:0] acl_bucket,
    output logic        [    HOST_WAYS-1:0][ HOST_INDEX_W-1:0] host_bucket,
    output logic                                               stash_free_found,
    output logic        [STASH_INDEX_W-1:0]                    stash_index,
    output logic        [STASH_INDEX_W-1:0]                    refill_select,
    output logic                                               stash_clear,
    output acl_row_t    [     ACL_WAYS-1:0][              1:0] acl_rows,
    output host_row_t   [    HOST_WAYS-1:0]                    host_rows,
    output logic        [     ACL_WAYS-1:0][    ACL_SLOTS-1:0] acl_occupied,
    output logic        [    HOST_WAYS-1:0][   HOST_SLOTS-1:0] host_occupied,
    output acl_row_t    [              1:0]                    acl_write_rows,
    output host_row_t                                          host_write_row,
    output logic                                               found,
    output logic                                               slot_free,
    output logic                                               in_table,
    output logic                                               place_way,
    output logic                                               refill_here
);

  // Command registers
  cmd_t                                            cmd_q;
  aupd_op_t                                        op_q;
  logic                                            wide_q;
  acl_rule_t                                       rule_q;
  logic      [    ACL_BANKS-1:0]                   acl_target_q;
  status_e                                         status_q;
  logic      [     DETAIL_W-1:0]                   detail_q;

  // Candidate rows, stash outcome and rows to write
  logic      [     ACL_WAYS-1:0][ ACL_INDEX_W-1:0] acl_bucket_q;
  logic      [    HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_bucket_q;
  logic                                            stash_hit_q;
  logic      [STASH_INDEX_W-1:0]                   stash_hit_index_q;
  logic                                            stash_free_found_q;
  logic      [STASH_INDEX_W-1:0]                   stash_free_index_q;
  acl_row_t  [     ACL_WAYS-1:0][             1:0] acl_rows_q;
  host_row_t [    HOST_WAYS-1:0]                   host_rows_q;
  logic      [     ACL_WAYS-1:0][   ACL_SLOTS-1:0] acl_match_q;
  logic      [     ACL_WAYS-1:0][   ACL_SLOTS-1:0] acl_occupied_q;
  logic      [    HOST_WAYS-1:0][  HOST_SLOTS-1:0] host_match_q;
  logic      [    HOST_WAYS-1:0][  HOST_SLOTS-1:0] host_occupied_q;
  acl_row_t  [              1:0]                   acl_write_rows_q;
  host_row_t                                       host_write_row_q;
  logic                                            write_slot_q;
  logic      [STASH_INDEX_W-1:0]                   refill_index_q;
  logic      [STASH_INDEX_W-1:0]                   stash_index_q;
  logic                                            stash_clear_q;

  // Decode the opcode as it is captured. The decoded bits go to the bank request logic of the
  // sequencer part, so they leave this part straight from flip-flops.
  aupd_op_t                                        op_in;

  assign op_in.acl_insert = (cmd_in.opcode == OP_ACL_INSERT);
  assign op_in.acl_delete = (cmd_in.opcode == OP_ACL_DELETE);
  assign op_in.host_insert = (cmd_in.opcode == OP_HOST_INSERT);
  assign op_in.host_replace = (cmd_in.opcode == OP_HOST_REPLACE);
  assign op_in.host_delete = (cmd_in.opcode == OP_HOST_DELETE);
  assign op_in.tuple_mask = (cmd_in.opcode == OP_TUPLE_MASK);
  assign op_in.range_write = (cmd_in.opcode == OP_RANGE_WRITE);
  assign op_in.host = op_in.host_insert || op_in.host_replace || op_in.host_delete;
  assign op_in.insert = op_in.acl_insert || op_in.host_insert;
  assign op = op_q;

  // Mask the rule key. An IPv4 rule keeps only the low address bits that a slot can hold.
  acl_key_t  rule_key;
  acl_rule_t masked_rule;
  logic      rule_wide;

  always_comb begin
    rule_key = cmd_q.rule.key;
    if (cmd_q.family == FAMILY_V4) begin
      rule_key.src[ADDR_W-1:V4_ADDR_W] = '0;
      rule_key.dst[ADDR_W-1:V4_ADDR_W] = '0;
    end
    masked_rule = cmd_q.rule;
    masked_rule.key = rule_key & tuples[cmd_q.tuple].mask;
  end

  assign rule_wide = (cmd_q.family == FAMILY_V6);

  // Compare the candidate rows
  logic [ ACL_WAYS-1:0][ ACL_SLOTS-1:0] acl_match;
  logic [HOST_WAYS-1:0][HOST_SLOTS-1:0] host_match;

  fhd_aupd_acl_slots u_acl_slots (
      .wide(wide_q),
      .key(rule_q.key),
      .range0(rule_q.range0),
      .range1(rule_q.range1),
      .rows(acl_rows_q),
      .match(acl_match),
      .occupied(acl_occupied)
  );

  always_comb begin
    for (int unsigned w = 0; w < HOST_WAYS; w++) begin
      for (int unsigned s = 0; s < HOST_SLOTS; s++) begin
        host_occupied[w][s] = host_rows_q[w][s].valid;
        host_match[w][s] = host_rows_q[w][s].valid && (host_rows_q[w][s].vrf == cmd_q.vrf) &&
            (host_rows_q[w][s].addr == cmd_q.addr);
      end
    end
  end

  // Pick a free slot for an insert, or the matching slot otherwise, way 0 first
  logic [1:0][1:0] free_slots;
  logic [1:0][1:0] match_slots;
  logic [1:0][1:0] target_slots;
  logic            place_slot;

  always_comb begin
    if (op.host) begin
      free_slots = ~host_occupied_q;
      match_slots = host_match_q;
      found = |host_match_q;
    end else begin
      free_slots = ~acl_occupied_q;
      match_slots = acl_match_q;
      found = (|acl_match_q) || stash_hit_q;
    end
    target_slots = op.insert ? free_slots : match_slots;
    slot_free = |free_slots;
    in_table = |match_slots;
    place_way = ~|target_slots[0];
    // Fill the emptier bucket first, because balanced buckets leave the search more free slots
    if (op.insert && (&free_slots[1]) && !(&free_slots[0])) begin
      place_way = 1'b1;
    end
    place_slot  = ~target_slots[place_way][0];
    refill_here = op.acl_delete && refill_found[place_way];
  end

  // Fill the leaf's first free slot, seen in the row just read, and later the slot vacated
  logic move_slot;

  assign move_slot = path_leaf ? (op.host ? host_occupied[path_way][0] :
      acl_occupied[path_way][0]) : path_slot;

  // Build the slot contents for each command
  logic       [ACL_RULE_W-1:0] rule_bits;
  acl_rule_t                   refill_rule;
  logic       [ACL_RULE_W-1:0] refill_bits;
  acl_slot_t  [           1:0] new_acl_slot;
  acl_slot_t  [           1:0] refill_acl_slot;
  host_slot_t                  new_host_slot;

  assign rule_bits   = rule_q;
  assign refill_rule = stash_rule;
  assign refill_bits = refill_rule;

  always_comb begin
    if (wide_q) begin
      new_acl_slot[0] = '{valid: 1'b1, payload: rule_bits[ACL_PAYLOAD_W-1:0]};
      refill_acl_slot[0] = '{valid: 1'b1, payload: refill_bits[ACL_PAYLOAD_W-1:0]};
    end else begin
      new_acl_slot[0] = '{valid: 1'b1, payload: pack_v4_rule(rule_q)};
      refill_acl_slot[0] = '{valid: 1'b1, payload: pack_v4_rule(refill_rule)};
    end
    new_acl_slot[1] = '{valid: 1'b1, payload: rule_bits[ACL_RULE_W-1:ACL_PAYLOAD_W]};
    refill_acl_slot[1] = '{valid: 1'b1, payload: refill_bits[ACL_RULE_W-1:ACL_PAYLOAD_W]};
    new_host_slot = '{valid: 1'b1, vrf: cmd_q.vrf, addr: cmd_q.addr, next_hop: cmd_q.next_hop};
    if (op.host_delete) begin
      new_host_slot = '0;
    end
    if (op.acl_delete) begin
      new_acl_slot = '0;
    end
  end

  // Take each row from its own bank of the command's tuple. An IPv6 tuple is even, so the low
  // halves come from its own banks and the high halves from those of the next tuple.
  logic     [ACL_WAYS-1:0][1:0] row_arrived;
  acl_row_t [ACL_WAYS-1:0][1:0] row_data;

  always_comb begin
    for (int unsigned w = 0; w < ACL_WAYS; w++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        int unsigned bank;
        bank = (32'(cmd_q.tuple) | h) * ACL_WAYS + w;
        row_arrived[w][h] = 1'b0;
        row_data[w][h] = '0;
        if (bank < ACL_BANKS && (h == 0 || wide_q)) begin
          row_arrived[w][h] = acl_rvalid[bank] && acl_target_q[bank];
          row_data[w][h] = acl_rdata[bank];
        end
      end
    end
  end

  // Capture the command, the rows and the outcome
  always_ff @(posedge clk) begin
    case (state)
      S_IDLE: begin
        cmd_q <= cmd_in;
        op_q <= op_in;
        detail_q <= '0;
        status_q <= ST_OK;
      end

      S_CHECK: begin
        wide_q <= rule_wide;
        rule_q <= masked_rule;
        acl_target_q <= rule_wide ? (ACL_BANKS'(4'b1111) << {cmd_q.tuple, 1'b0}) :
            (ACL_BANKS'(2'b11) << {cmd_q.tuple, 1'b0});
        if (op.acl_insert || op.acl_delete) begin
          status_q <= rule_family_bad ? ST_BAD_TUPLE : ST_OK;
        end else if (op.tuple_mask) begin
          status_q <= mask_bad ? ST_BAD_TUPLE : (mask_busy ? ST_TUPLE_BUSY : ST_OK);
        end else if (!op.host && !op.range_write) begin
          status_q <= ST_BAD_OPCODE;
        end
      end

      S_HASH: begin
        acl_bucket_q <= acl_hash_bucket;
        host_bucket_q <= host_hash_bucket;
        stash_hit_q <= scan_hit;
        stash_hit_index_q <= scan_hit_index;
        stash_free_found_q <= scan_free_found;
        stash_free_index_q <= scan_free_index;
      end

      S_READ, S_SEARCH, S_MOVE_WAIT: begin
        for (int unsigned w = 0; w < ACL_WAYS; w++) begin
          for (int unsigned h = 0; h < 2; h++) begin
            if (row_arrived[w][h]) begin
              acl_rows_q[w][h] <= row_data[w][h];
            end
          end
        end
        for (int unsigned w = 0; w < HOST_WAYS; w++) begin
          if (host_rvalid[w]) begin
            host_rows_q[w] <= host_rdata[w];
          end
        end
        if ((state == S_SEARCH) && search_finished) begin
          if (search_found) begin
            detail_q[DETAIL_MOVES_LSB+:DETAIL_MOVES_W] <= search_moves;
          end else if (op.acl_insert && stash_free_found_q) begin
            detail_q[DETAIL_STASH] <= 1'b1;
          end else begin
            status_q <= ST_TABLE_FULL;
          end
        end
      end

      // Move the parent's entry in, or the new entry at the root
      S_MOVE_BUILD: begin
        for (int unsigned h = 0; h < 2; h++) begin
          acl_write_rows_q[h] <= acl_rows_q[path_way][h];
          acl_write_rows_q[h][move_slot] <= path_root ? new_acl_slot[h] :
              acl_rows_q[!path_way][h][source_slot];
        end
        host_write_row_q <= host_rows_q[path_way];
        host_write_row_q[move_slot] <= path_root ? new_host_slot :
            host_rows_q[!path_way][source_slot];
      end

      S_MATCH: begin
        acl_match_q <= acl_match;
        acl_occupied_q <= acl_occupied;
        host_match_q <= host_match;
        host_occupied_q <= host_occupied;
      end

      S_PLACE: begin
        write_slot_q   <= place_slot;
        refill_index_q <= refill_index[place_way];
        stash_clear_q  <= op.acl_delete;
        stash_index_q  <= op.acl_delete ? stash_hit_index_q : stash_free_index_q;
        for (int unsigned h = 0; h < 2; h++) begin
          acl_write_rows_q[h] <= acl_rows_q[place_way][h];
          acl_write_rows_q[h][place_slot] <= new_acl_slot[h];
        end
        host_write_row_q <= host_rows_q[place_way];
        if (op.host_replace) begin
          host_write_row_q[place_slot].next_hop <= cmd_q.next_hop;
        end else begin
          host_write_row_q[place_slot] <= new_host_slot;
        end
        if (op.insert && found) begin
          status_q <= ST_EXISTS;
        end else if (!op.insert && !found) begin
          status_q <= ST_NOT_FOUND;
        end
      end

      // Put the stash rule into the slot that the delete freed
      S_REFILL_BUILD: begin
        for (int unsigned h = 0; h < 2; h++) begin
          acl_write_rows_q[h][write_slot_q] <= refill_acl_slot[h];
        end
        stash_index_q <= refill_index_q;
      end

      // Hold the captured values
      S_WRITE, S_REFILL, S_STASH, S_CONFIG, S_DRAIN, S_FINISH, S_MOVE_READ, S_MOVE_WRITE,
      S_MOVE_STEP: begin
      end

      default: begin
      end
    endcase
  end

  assign cmd = cmd_q;
  assign wide = wide_q;
  assign rule = rule_q;
  assign acl_target = acl_target_q;
  assign status = status_q;
  assign detail = detail_q;
  assign acl_bucket = acl_bucket_q;
  assign host_bucket = host_bucket_q;
  assign stash_free_found = stash_free_found_q;
  assign stash_index = stash_index_q;
  assign refill_select = refill_index_q;
  assign stash_clear = stash_clear_q;
  assign acl_rows = acl_rows_q;
  assign host_rows = host_rows_q;
  assign acl_write_rows = acl_write_rows_q;
  assign host_write_row = host_write_row_q;

endmodule

// ACL update engine reference model

package fhd_aupd_ref_pkg;
  import fhd_pkg::*;

  localparam int unsigned RANGE_REF_W = $bits(range_ref_t);
  localparam int unsigned KERNEL_W = 2 * HASH_W;

  typedef logic [TUPLE_W+ACL_KEY_W+2*RANGE_REF_W-1:0] identity_t;
  typedef logic [TUPLE_W+ACL_RULE_W-1:0] stored_t;
  typedef logic [HOST_HASH_IN_W-1:0] host_key_t;

  // Bounds of the cuckoo path search
  localparam int unsigned SEARCH_LIST = 64;
  localparam int unsigned SEARCH_DEPTH = 32;

  // One slot of a tuple's table
  typedef struct {
    int unsigned way;
    int unsigned row;
    int unsigned slot;
  } slot_ref_t;

  // Hash an ACL key for one way
  function automatic int unsigned acl_bucket(input acl_key_t key, input int unsigned way);
    /*verilator no_inline_task*/
    logic [HASH_W-1:0] h;
    for (int j = 0; j < HASH_W; j++) begin
      h[j] = ^(key & ((way == 0) ? fhd_h3_pkg::H3_ACL_WAY0[j] : fhd_h3_pkg::H3_ACL_WAY1[j]));
    end
    return (int'(h) * 5) >> ACL_BUCKET_SHIFT;
  endfunction

  // Hash a host key for one way
  function automatic int unsigned host_bucket(input host_key_t key, input int unsigned way);
    /*verilator no_inline_task*/
    logic [HASH_W-1:0] h;
    for (int j = 0; j < HASH_W; j++) begin
      h[j] = ^(key & ((way == 0) ? fhd_h3_pkg::H3_HOST_WAY0[j] : fhd_h3_pkg::H3_HOST_WAY1[j]));
    end
    return (int'(h) * 5) >> HOST_BUCKET_SHIFT;
  endfunction

  // Image of one input bit under both hash matrices
  function automatic logic [KERNEL_W-1:0] column_image(input bit acl, input int unsigned bit_index);
    /*verilator no_inline_task*/
    logic [KERNEL_W-1:0] image;
    for (int j = 0; j < HASH_W; j++) begin
      if (acl) begin
        image[j] = fhd_h3_pkg::H3_ACL_WAY0[j][bit_index];
        image[HASH_W+j] = fhd_h3_pkg::H3_ACL_WAY1[j][bit_index];
      end else begin
        image[j] = fhd_h3_pkg::H3_HOST_WAY0[j][bit_index];
        image[HASH_W+j] = fhd_h3_pkg::H3_HOST_WAY1[j][bit_index];
      end
    end
    return image;
  endfunction

  // Find input differences that leave the hashes of the chosen ways unchanged, using only
  // allowed bits. H3 is linear, so a key XOR any such difference keeps those buckets.
  function automatic void kernel_vectors(input bit acl, input logic [ACL_KEY_W-1:0] allowed,
                                         input logic [1:0] ways, input int unsigned wanted,
                                         output logic [ACL_KEY_W-1:0] found[$]);
    /*verilator no_inline_task*/
    logic [KERNEL_W-1:0] basis_image[KERNEL_W];
    logic [ACL_KEY_W-1:0] basis_combo[KERNEL_W];
    bit have[KERNEL_W];
    int unsigned width;
    width = acl ? ACL_KEY_W : HOST_HASH_IN_W;
    found.delete();
    for (int p = 0; p < KERNEL_W; p++) begin
      have[p] = 1'b0;
    end
    for (int unsigned i = 0; i < width && found.size() < wanted; i++) begin
      logic [KERNEL_W-1:0] image;
      logic [ACL_KEY_W-1:0] combo;
      bit placed;
      if (!allowed[i]) begin
        continue;
      end
      image = column_image(acl, i) & {{HASH_W{ways[1]}}, {HASH_W{ways[0]}}};
      combo = '0;
      combo[i] = 1'b1;
      placed = 1'b0;
      for (int p = KERNEL_W - 1; p >= 0 && !placed; p--) begin
        if (image[p]) begin
          if (have[p]) begin
            image ^= basis_image[p];
            combo ^= basis_combo[p];
          end else begin
            have[p] = 1'b1;
            basis_image[p] = image;
            basis_combo[p] = combo;
            placed = 1'b1;
          end
        end
      end
      if (!placed) begin
        found.push_back(combo);
      end
    end
  endfunction

  function automatic acl_key_t prefix_mask(input int unsigned src_length,
                                           input int unsigned dst_length, input bit v4);
    acl_key_t mask;
    int unsigned width;
    width = v4 ? V4_ADDR_W : ADDR_W;
    mask  = '0;
    for (int i = 0; i < src_length; i++) begin
      mask.src[width-1-i] = 1'b1;
    end
    for (int i = 0; i < dst_length; i++) begin
      mask.dst[width-1-i] = 1'b1;
    end
    return mask;
  endfunction

  function automatic acl_key_t field_mask(input bit vrf, input bit proto, input bit dport,
                                          input bit dscp);
    acl_key_t mask;
    mask = '0;
    mask.vrf = {VRF_W{vrf}};
    mask.proto = {PROTO_W{proto}};
    mask.dport = {PORT_W{dport}};
    mask.dscp = {DSCP_W{dscp}};
    return mask;
  endfunction

  // Tuple masks of the occupancy fills, a different prefix pair in every tuple
  function automatic acl_key_t fill_mask(input bit v6, input int unsigned tuple);
    acl_key_t prefixes;
    acl_key_t fields;
    if (v6) begin
      prefixes = prefix_mask(48 + 8 * tuple, 64 + 8 * tuple, 1'b0);
      fields   = field_mask(1'b1, 1'b1, 1'b1, 1'b0);
    end else begin
      prefixes = prefix_mask(8 + 3 * tuple, 32 - tuple, 1'b1);
      fields   = field_mask(1'b1, 1'b1, 1'b1, 1'(tuple % 2));
    end
    return prefixes | fields;
  endfunction

  function automatic identity_t identity_of(input logic [TUPLE_W-1:0] tuple, input acl_rule_t rule);
    /*verilator no_inline_task*/
    return {tuple, rule.key, rule.range0, rule.range1};
  endfunction

  // Expected table contents and configuration
  class fhd_aupd_model;
    tuple_cfg_t tuples[ACL_TUPLES];
    int unsigned rule_count[ACL_TUPLES];
    stored_t identities[identity_t];
    int unsigned rules[stored_t];
    logic [NEXT_HOP_W-1:0] hosts[host_key_t];

    // Bucket slots of every tuple, an IPv6 rule held whole in its even tuple
    bit slot_used[ACL_TUPLES][ACL_WAYS][ACL_ROWS][ACL_SLOTS];
    acl_rule_t slot_rule[ACL_TUPLES][ACL_WAYS][ACL_ROWS][ACL_SLOTS];
    int unsigned listed_in[ACL_WAYS][ACL_ROWS];
    int unsigned searches;
    int unsigned search_list = SEARCH_LIST;

    function new();
      clear();
    endfunction

    function void clear();
      for (int t = 0; t < ACL_TUPLES; t++) begin
        tuples[t] = '0;
        rule_count[t] = 0;
        for (int w = 0; w < ACL_WAYS; w++) begin
          for (int row = 0; row < ACL_ROWS; row++) begin
            for (int s = 0; s < ACL_SLOTS; s++) begin
              slot_used[t][w][row][s] = 1'b0;
            end
          end
        end
      end
      for (int w = 0; w < ACL_WAYS; w++) begin
        for (int row = 0; row < ACL_ROWS; row++) begin
          listed_in[w][row] = 0;
        end
      end
      searches = 0;
      identities.delete();
      rules.delete();
      hosts.delete();
    endfunction

    function bit claimed(input int unsigned tuple);
      return (tuple % 2 == 1) && tuples[tuple-1].valid && (tuples[tuple-1].family == FAMILY_V6);
    endfunction

    function bit wide(input int unsigned tuple);
      return tuples[tuple].valid && (tuples[tuple].family == FAMILY_V6);
    endfunction

    // Tuple mask write
    function status_e mask_status(input int unsigned tuple, input bit enable,
                                  input family_e family);
      bit mask_wide;
      mask_wide = enable && (family == FAMILY_V6);
      if ((mask_wide && (tuple % 2 == 1)) || claimed(tuple)) begin
        return ST_BAD_TUPLE;
      end
      if (rule_count[tuple] != 0) begin
        return ST_TUPLE_BUSY;
      end
      if (mask_wide && (tuples[tuple+1].valid || rule_count[tuple+1] != 0)) begin
        return ST_TUPLE_BUSY;
      end
      return ST_OK;
    endfunction

    function void apply_mask(input int unsigned tuple, input bit enable, input family_e family,
                             input acl_key_t mask);
      tuples[tuple] = enable ? '{valid: 1'b1, family: family, mask: mask} : '0;
    endfunction

    // ACL rule checks
    function bit rule_refused(input int unsigned tuple, input family_e family);
      return !tuples[tuple].valid || (tuples[tuple].family != family) || claimed(tuple);
    endfunction

    function acl_rule_t masked(input int unsigned tuple, input family_e family,
                               input acl_rule_t rule);
      acl_rule_t result;
      result = rule;
      if (family == FAMILY_V4) begin
        result.key.src = {{(ADDR_W - V4_ADDR_W) {1'b0}}, rule.key.src[V4_ADDR_W-1:0]};
        result.key.dst = {{(ADDR_W - V4_ADDR_W) {1'b0}}, rule.key.dst[V4_ADDR_W-1:0]};
      end
      result.key = result.key & tuples[tuple].mask;
      return result;
    endfunction

    function bit has_rule(input int unsigned tuple, input acl_rule_t rule);
      return identities.exists(identity_of(TUPLE_W'(tuple), rule));
    endfunction

    function void add_rule(input int unsigned tuple, input acl_rule_t rule);
      identities[identity_of(TUPLE_W'(tuple), rule)] = {TUPLE_W'(tuple), rule};
      rules[{TUPLE_W'(tuple), rule}] = 0;
      rule_count[tuple]++;
    endfunction

    function void remove_rule(input int unsigned tuple, input acl_rule_t rule);
      identity_t identity;
      identity = identity_of(TUPLE_W'(tuple), rule);
      rules.delete(identities[identity]);
      identities.delete(identity);
      rule_count[tuple]--;
    endfunction

    function int unsigned total_rules();
      return rules.num();
    endfunction

    function int unsigned bucket_load(input int unsigned tuple, input int unsigned way,
                                      input int unsigned row);
      return (slot_used[tuple][way][row][0] ? 1 : 0) + (slot_used[tuple][way][row][1] ? 1 : 0);
    endfunction

    function void write_slot(input int unsigned tuple, input slot_ref_t target,
                             input acl_rule_t rule);
      slot_used[tuple][target.way][target.row][target.slot] = 1'b1;
      slot_rule[tuple][target.way][target.row][target.slot] = rule;
    endfunction

    // Place a stored rule in its tuple's buckets in the cuckoo insert order of the interface
    // guide. The written slots are listed in write order, the new rule's slot last, so the
    // number of moves is one less than their count. A failed search returns 0 and leaves the
    // table unchanged.
    function bit place_rule(input int unsigned tuple, input acl_rule_t rule,
                            output slot_ref_t written[$]);
      int unsigned root[ACL_WAYS];
      int unsigned load[ACL_WAYS];
      int unsigned list_row[ACL_WAYS][$];
      int unsigned list_depth[ACL_WAYS][$];
      int list_round[ACL_WAYS][$];
      int list_parent[ACL_WAYS][$];
      int unsigned list_slot[ACL_WAYS][$];
      int unsigned head[ACL_WAYS];
      int reading[ACL_WAYS];
      int round;
      written.delete();

      // Read the candidate buckets
      searches++;
      for (int w = 0; w < ACL_WAYS; w++) begin
        root[w] = acl_bucket(rule.key, w);
        load[w] = bucket_load(tuple, w, root[w]);
        list_row[w].push_back(root[w]);
        list_depth[w].push_back(0);
        list_round[w].push_back(-2);
        list_parent[w].push_back(-1);
        list_slot[w].push_back(0);
        listed_in[w][root[w]] = searches;
        head[w] = 1;
        reading[w] = 0;
      end

      // Place without moves
      if (load[0] < ACL_SLOTS || load[1] < ACL_SLOTS) begin
        slot_ref_t target;
        target.way  = (load[0] == ACL_SLOTS || (load[1] == 0 && load[0] == 1)) ? 1 : 0;
        target.row  = root[target.way];
        target.slot = slot_used[tuple][target.way][target.row][0] ? 1 : 0;
        write_slot(tuple, target, rule);
        written.push_back(target);
        return 1'b1;
      end

      // Search in rounds, one bucket read per way and round
      round = 0;
      forever begin
        for (int s = 0; s < ACL_SLOTS; s++) begin
          for (int w = 0; w < ACL_WAYS; w++) begin
            int unsigned index;
            int unsigned row;
            int unsigned way;
            int unsigned child;
            if (reading[w] < 0) begin
              continue;
            end
            index = reading[w];
            if (list_depth[w][index] >= SEARCH_DEPTH) begin
              continue;
            end
            row   = list_row[w][index];
            way   = 1 - w;
            child = acl_bucket(slot_rule[tuple][w][row][s].key, way);
            if (listed_in[way][child] == searches) begin
              continue;
            end

            // Run the path back from the leaf, each entry into the slot the next one left
            if (bucket_load(tuple, way, child) < ACL_SLOTS) begin
              slot_ref_t target;
              int from_way;
              int from_index;
              int unsigned from_slot;
              target = '{way: way, row: child, slot: slot_used[tuple][way][child][0] ? 1 : 0};
              from_way = w;
              from_index = index;
              from_slot = s;
              forever begin
                slot_ref_t source;
                source = '{way: from_way, row: list_row[from_way][from_index], slot: from_slot};
                write_slot(tuple, target, slot_rule[tuple][source.way][source.row][source.slot]);
                written.push_back(target);
                target = source;
                if (list_parent[from_way][from_index] < 0) begin
                  break;
                end
                from_slot  = list_slot[from_way][from_index];
                from_index = list_parent[from_way][from_index];
                from_way   = 1 - from_way;
              end
              write_slot(tuple, target, rule);
              written.push_back(target);
              return 1'b1;
            end

            if (list_row[way].size() < search_list) begin
              listed_in[way][child] = searches;
              list_row[way].push_back(child);
              list_depth[way].push_back(list_depth[w][index] + 1);
              // List round 0's slot 1 children as of round 1, so none is read before round 3
              list_round[way].push_back((round == 0 && s == 1) ? 1 : round);
              list_parent[way].push_back(index);
              list_slot[way].push_back(s);
            end
          end
        end

        // Pick the next reads, each listed two rounds back or earlier
        round++;
        for (int w = 0; w < ACL_WAYS; w++) begin
          reading[w] = -1;
          if (head[w] < list_row[w].size() && list_round[w][head[w]] <= round - 2) begin
            reading[w] = head[w];
            head[w]++;
          end
        end
        if (reading[0] < 0 && reading[1] < 0 && head[0] == list_row[0].size() &&
            head[1] == list_row[1].size()) begin
          return 1'b0;
        end
      end
    endfunction
  endclass

  // Rule stream of one fill draw. A splitmix64 generator seeded with the draw number keeps the
  // stream independent of the simulator, so the RTL bench and the model-only occupancy bench
  // insert the same rules for the same draw.
  class fhd_aupd_fill_draw;
    longint unsigned state;

    function new(input int unsigned draw);
      state = 64'(draw);
    endfunction

    function longint unsigned next();
      longint unsigned mixed;
      state += 64'h9e37_79b9_7f4a_7c15;
      mixed = state;
      mixed = (mixed ^ (mixed >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      mixed = (mixed ^ (mixed >> 27)) * 64'h94d0_49bb_1331_11eb;
      return mixed ^ (mixed >> 31);
    endfunction

    function acl_rule_t rule();
      acl_rule_t result;
      result.key.vrf = VRF_W'(next());
      result.key.src = {next(), next()};
      result.key.dst = {next(), next()};
      result.key.proto = PROTO_W'(next());
      result.key.sport = PORT_W'(next());
      result.key.dport = PORT_W'(next());
      result.key.dscp = DSCP_W'(next());
      result.range0 = range_ref_t'(RANGE_REF_W'(next()));
      result.range1 = range_ref_t'(RANGE_REF_W'(next()));
      result.rule_id = '0;
      result.prio = PRIO_W'(next());
      result.action = ACTION_W'(next());
      return result;
    endfunction

    // Draw rules until one is new to the tuple, and give it the rule ID
    function acl_rule_t unique_rule(fhd_aupd_model model, input int unsigned tuple,
                                    input family_e family, input int unsigned rule_id);
      acl_rule_t result;
      do begin
        result = rule();
      end while (model.has_rule(
          tuple, model.masked(tuple, family, result)
      ));
      result.rule_id = RULE_ID_W'(rule_id);
      return result;
    endfunction
  endclass

endpackage

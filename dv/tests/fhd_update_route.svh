// Route and host route commands back to back

// Insert, replace and delete of one prefix queued with no gap, so that every command walks the
// rows that the command before it has just published. Seven prefixes cover each kind of
// publishing write: a node of an existing array, a fresh path below the deepest node, a /48 bit,
// a /0 in a populated VRF, and a root table entry of an empty VRF. The runs go once with the
// completion stream free, once held back and drained one cycle at a time, and once under random
// backpressure, always at full lookup load.
class fhd_test_update_same_prefix extends fhd_update_base;
  update_target targets[$];
  int vrf;
  int rounds = 2;
  int commands_sent;

  function new(string name = "update_same_prefix");
    super.new(name);
  endfunction

  function update_target target(int vrf, bit v6, bit [127:0] addr, int length, int covering_hop,
                                string what);
    update_target t;
    t.vrf = vrf;
    t.v6 = v6;
    t.addr = addr;
    t.length = length;
    t.present = 1'b0;
    t.next_hop = 0;
    t.covering_hop = covering_hop;
    t.what = what;
    return t;
  endfunction

  // Queue one command and follow the target's state, with the status the specification gives
  task command(int index, bit [7:0] opcode);
    update_target t = targets[index];
    int status;
    int next_hop = take_hop();
    case (opcode)
      OpRouteInsert: begin
        status = t.present ? StatusExists : StatusOk;
        env.route_insert(t.vrf, t.v6, with_junk(t.v6, t.addr, t.length), t.length, next_hop, status);
        if (!t.present) begin
          t.present  = 1'b1;
          t.next_hop = next_hop;
        end
      end
      OpRouteReplace: begin
        status = t.present ? StatusOk : StatusNotFound;
        env.route_replace(t.vrf, t.v6, with_junk(t.v6, t.addr, t.length), t.length, next_hop,
                          status);
        if (t.present) t.next_hop = next_hop;
      end
      default: begin
        status = t.present ? StatusOk : StatusNotFound;
        env.route_delete(t.vrf, t.v6, with_junk(t.v6, t.addr, t.length), t.length, status);
        t.present = 1'b0;
      end
    endcase
    targets[index] = t;
    commands_sent++;
  endtask

  // Nine commands on one prefix, each run flipping whether the prefix is present
  task run_sequence(int index);
    bit [7:0] from_absent[9] = '{
        OpRouteInsert,
        OpRouteInsert,
        OpRouteReplace,
        OpRouteReplace,
        OpRouteDelete,
        OpRouteDelete,
        OpRouteReplace,
        OpRouteInsert,
        OpRouteReplace
    };
    bit [7:0] from_present[9] = '{
        OpRouteReplace,
        OpRouteDelete,
        OpRouteInsert,
        OpRouteInsert,
        OpRouteDelete,
        OpRouteDelete,
        OpRouteInsert,
        OpRouteReplace,
        OpRouteDelete
    };
    bit present = targets[index].present;
    for (int i = 0; i < 9; i++) command(index, present ? from_present[i] : from_absent[i]);
  endtask

  // Every target's keys, and keys of the routes around them
  function void target_keys(ref key_item keys[$]);
    foreach (targets[i]) prefix_keys(targets[i], keys);
  endfunction

  // Compare a key inside every target with the specification, with the flood stopped
  task expect_targets(string text);
    quiet_point(text);
    foreach (targets[i]) expect_target(targets[i]);
    step($sformatf("%s: every target looked up", text));
  endtask

  task run_phase(int phase, key_item keys[$]);
    string names[3] = '{"completion stream free", "completions held and taken one at a time",
                        "random completion backpressure"};
    int first = commands_sent;
    flood(keys);
    env.cycles(50);
    if (phase == 1) held_batch_start();
    if (phase == 2) env.set_cpl_backpressure(60);
    foreach (targets[i]) run_sequence(i);
    if (phase == 1) held_batch_end(40);
    wait_commands();
    env.set_cpl_backpressure(0);
    drain_results();
    expect_targets($sformatf(
                   "%s: %0d commands back to back on %0d prefixes",
                   names[phase],
                   commands_sent - first,
                   targets.size()
                   ));
  endtask

  task run();
    key_item keys[$];
    bit [31:0] v4_base;
    bit [127:0] v6_base;
    int hop_v4_default;
    int hop_v4_covering;
    int hop_v6_covering;
    void'($value$plusargs("rounds=%d", rounds));
    start_watchdog();
    watch();
    vrf = 100 + $urandom_range(99);
    v4_base = {8'd10, 8'($urandom()), 8'($urandom() & 8'hf8), 8'h0};
    v6_base = {32'h2001_0db8, 16'($urandom()) & 16'hffc0, 80'h0};

    // Routes around the targets: defaults, covering prefixes and a neighbour in each node
    hop_v4_default = take_hop();
    hop_v4_covering = take_hop();
    hop_v6_covering = take_hop();
    env.route_insert(vrf, 1'b0, 128'h0, 0, hop_v4_default, StatusOk);
    env.route_insert(vrf, 1'b0, {96'h0, v4_base}, 16, hop_v4_covering, StatusOk);
    env.route_insert(vrf, 1'b0, {96'h0, v4_base}, 24, take_hop(), StatusOk);
    env.route_insert(vrf, 1'b1, v6_base, 32, hop_v6_covering, StatusOk);
    env.route_insert(vrf, 1'b1, v6_base | (128'h1 << 80), 48, take_hop(), StatusOk);

    // Targets: a /24 beside the existing one, a /32 and a /66 below the deepest node, a /48
    // beside the existing one, the VRF's own /0, and a /0 and a /66 each alone in its VRF
    targets.push_back(target(vrf, 1'b0, {96'h0, v4_base | 32'h100}, 24, hop_v4_covering,
                             "IPv4 /24 in an existing node"));
    targets.push_back(target(vrf, 1'b0, {96'h0, v4_base | 32'h0000_024d}, 32, hop_v4_covering,
                             "IPv4 /32 below the deepest node"));
    targets.push_back(target(vrf, 1'b1, v6_base | {32'h0, 16'h0, 16'h0077, 64'h0} | (128'h3 << 62),
                             66, hop_v6_covering, "IPv6 /66 below the deepest node"));
    targets.push_back(target(vrf, 1'b1, v6_base | (128'h2 << 80), 48, hop_v6_covering,
                             "IPv6 /48 beside another"));
    targets.push_back(target(vrf, 1'b0, {96'h0, 32'h0b00_0001}, 0, -1, "IPv4 /0 of the VRF"));
    targets[$].present = 1'b1;
    targets[$].next_hop = hop_v4_default;
    targets.push_back(target(vrf + 200, 1'b0, {96'h0, $urandom()}, 0, -1,
                             "IPv4 /0 alone in its VRF"));
    targets.push_back(target(vrf + 300, 1'b1, fhd_key_gen::random_addr(), 66, -1,
                             "IPv6 /66 alone in its VRF"));
    wait_commands();
    foreach (targets[i]) progress($sformatf("target %0d: %s", i, targets[i].what));
    expect_targets($sformatf("VRF %0d loaded", vrf));

    target_keys(keys);
    for (int round = 0; round < rounds; round++)
    for (int phase = 0; phase < 3; phase++) run_phase(phase, keys);

    stop_flood();
    settle();
    env.check_counters();
    progress($sformatf(
             "%0d commands, %0d results checked, floor at state %0d, %0d errors",
             commands_sent,
             env.scoreboard.results_checked,
             env.scoreboard.floor,
             env.errors()
             ));
  endtask
endclass

// Commands on neighbouring routes queued with no gap, so that each one reads a row that the one
// before it has just rewritten: prefixes sharing one level-4 node, /48 bits of one level-7 node,
// and IPv6 /66 routes whose inserts split one skip row and whose deletes merge it again
class fhd_test_update_route_neighbours extends fhd_update_base;
  update_target node_targets[$];
  update_target skip_targets[$];
  update_target slash48_targets[$];
  int rounds = 2;

  function new(string name = "update_route_neighbours");
    super.new(name);
  endfunction

  // Insert or delete one target, with the status the specification gives
  task toggle(ref update_target group[$], input int index);
    update_target t = group[index];
    if (t.present) begin
      env.route_delete(t.vrf, t.v6, with_junk(t.v6, t.addr, t.length), t.length, StatusOk);
      t.present = 1'b0;
    end else begin
      t.next_hop = take_hop();
      env.route_insert(t.vrf, t.v6, with_junk(t.v6, t.addr, t.length), t.length, t.next_hop,
                       StatusOk);
      t.present = 1'b1;
    end
    group[index] = t;
  endtask

  task replace(ref update_target group[$], input int index);
    update_target t = group[index];
    int next_hop = take_hop();
    env.route_replace(t.vrf, t.v6, with_junk(t.v6, t.addr, t.length), t.length, next_hop,
                      t.present ? StatusOk : StatusNotFound);
    if (t.present) t.next_hop = next_hop;
    group[index] = t;
  endtask

  // All in, all replaced, all out, then in the order given, leaving every other one in
  task toggle_group(ref update_target group[$], input int order[$]);
    foreach (group[i]) if (!group[i].present) toggle(group, i);
    foreach (group[i]) replace(group, i);
    foreach (group[i]) toggle(group, i);
    foreach (order[i]) toggle(group, order[i]);
    foreach (order[i]) replace(group, order[i]);
    foreach (order[i]) if (i % 2 == 0) toggle(group, order[i]);
  endtask

  task expect_all(string text);
    quiet_point(text);
    foreach (node_targets[i]) expect_target(node_targets[i]);
    foreach (skip_targets[i]) expect_target(skip_targets[i]);
    foreach (slash48_targets[i]) expect_target(slash48_targets[i]);
    step($sformatf("%s: every target looked up", text));
  endtask

  task run_batches(int phase);
    int order[$];
    if (phase == 1) held_batch_start();
    if (phase == 2) env.set_cpl_backpressure(60);
    order = '{0, 2, 4, 1, 3, 5};
    toggle_group(node_targets, order);
    order = '{1, 3, 0, 2, 4};
    toggle_group(skip_targets, order);
    order = '{3, 0, 2, 1};
    toggle_group(slash48_targets, order);
    if (phase == 1) held_batch_end(40);
    wait_commands();
    env.set_cpl_backpressure(0);
    drain_results();
  endtask

  task run();
    key_item keys[$];
    int vrf = 500 + $urandom_range(99);
    int skip_vrf = vrf + 100;
    bit [31:0] v4_base = {8'd10, 8'($urandom()), 16'h0};
    bit [127:0] v6_base = {32'h2001_0db8, 16'($urandom()) & 16'hffc0, 80'h0};
    bit [127:0] deep = fhd_key_gen::random_addr();
    int hop_v4 = take_hop();
    int hop_v6 = take_hop();
    int lengths[6] = '{19, 20, 21, 22, 23, 24};
    int split_at[5] = '{0, 60, 40, 20, 7};
    void'($value$plusargs("rounds=%d", rounds));
    start_watchdog();
    watch();

    env.route_insert(vrf, 1'b0, {96'h0, v4_base}, 16, hop_v4, StatusOk);
    env.route_insert(vrf, 1'b1, v6_base, 32, hop_v6, StatusOk);

    // Six prefixes of one level-4 node, /19 to /24, none covering another
    for (int i = 0; i < 6; i++) begin
      update_target t;
      t.vrf = vrf;
      t.v6 = 1'b0;
      t.length = lengths[i];
      t.addr = {96'h0, v4_base | (32'h1 << (32 - lengths[i]))};
      t.present = 1'b0;
      t.covering_hop = hop_v4;
      t.what = $sformatf("IPv4 /%0d", lengths[i]);
      node_targets.push_back(t);
    end

    // IPv6 /66 routes alone in a VRF, the first one a long chain and each other one leaving it
    // at a different level, so that inserts split its skip row and deletes merge it
    for (int i = 0; i < 5; i++) begin
      update_target t;
      t.vrf = skip_vrf;
      t.v6 = 1'b1;
      t.length = 66;
      t.addr = deep;
      if (i > 0) t.addr[127-split_at[i]] = !deep[127-split_at[i]];
      t.present = 1'b0;
      t.covering_hop = -1;
      t.what = (i == 0) ? "IPv6 /66 chain" : $sformatf("IPv6 /66 leaving it at bit %0d", split_at[i]);
      skip_targets.push_back(t);
    end

    // Four /48 bits of one level-7 node
    for (int i = 0; i < 4; i++) begin
      update_target t;
      t.vrf = vrf;
      t.v6 = 1'b1;
      t.length = 48;
      t.addr = v6_base | (128'(i * 9) << 80);
      t.present = 1'b0;
      t.covering_hop = hop_v6;
      t.what = $sformatf("IPv6 /48 number %0d", i);
      slash48_targets.push_back(t);
    end
    wait_commands();
    progress($sformatf(
             "VRF %0d: %0d prefixes in one level-4 node and %0d /48 bits in one level-7 node, VRF %0d: %0d IPv6 /66 routes on one chain",
             vrf,
             node_targets.size(),
             slash48_targets.size(),
             skip_vrf,
             skip_targets.size()
             ));

    foreach (node_targets[i]) prefix_keys(node_targets[i], keys);
    foreach (skip_targets[i]) prefix_keys(skip_targets[i], keys);
    foreach (slash48_targets[i]) prefix_keys(slash48_targets[i], keys);
    for (int round = 0; round < rounds; round++)
    for (int phase = 0; phase < 3; phase++) begin
      flood(keys);
      env.cycles(50);
      run_batches(phase);
      expect_all($sformatf("round %0d, phase %0d", round, phase));
    end

    // Leave every pool as it was after reset, once the releases are due
    foreach (node_targets[i]) if (node_targets[i].present) toggle(node_targets, i);
    foreach (skip_targets[i]) if (skip_targets[i].present) toggle(skip_targets, i);
    foreach (slash48_targets[i]) if (slash48_targets[i].present) toggle(slash48_targets, i);
    env.wait_released();
    begin
      int free_words[PoolCount];
      env.check_pools(free_words);
    end
    step("every neighbour deleted and the pools read back");
  endtask
endclass

// Host route commands on one address and on addresses that share both rows, queued with no gap,
// so that each read-modify-write of a row follows the write of the command before it
class fhd_test_update_host_back_to_back extends fhd_update_base;
  int vrf;
  int default_hop;
  bit [127:0] hosts[5];
  bit present[5];
  int host_hop[5];
  int rounds = 2;

  function new(string name = "update_host_back_to_back");
    super.new(name);
  endfunction

  // Four hosts fill both buckets of the pair, and a fifth has nowhere to go
  function int placed_count();
    int count = 0;
    foreach (present[i]) if (present[i]) count++;
    return count;
  endfunction

  task insert(int i);
    int next_hop = take_hop();
    int status = present[i] ? StatusExists : (placed_count() < 4 ? StatusOk : StatusTableFull);
    env.host_insert(vrf, hosts[i], next_hop, status);
    if (status == StatusOk) begin
      present[i]  = 1'b1;
      host_hop[i] = next_hop;
    end
  endtask

  task replace(int i);
    int next_hop = take_hop();
    env.host_replace(vrf, hosts[i], next_hop, present[i] ? StatusOk : StatusNotFound);
    if (present[i]) host_hop[i] = next_hop;
  endtask

  task remove(int i);
    env.host_delete(vrf, hosts[i], present[i] ? StatusOk : StatusNotFound);
    present[i] = 1'b0;
  endtask

  // Each line is one back-to-back run on the shared bucket pair
  task batches();
    insert(0);
    remove(0);
    insert(0);
    replace(0);
    remove(0);
    remove(0);
    replace(0);
    insert(0);
    insert(0);
    for (int i = 1; i < 5; i++) insert(i);
    for (int i = 0; i < 5; i++) replace(i);
    remove(1);
    insert(4);
    remove(4);
    insert(1);
    remove(0);
    remove(2);
    insert(2);
    insert(0);
    insert(4);
    for (int i = 0; i < 5; i++) remove(i);
    for (int i = 4; i >= 0; i--) insert(i);
    remove(3);
    insert(3);
    replace(3);
    remove(3);
    remove(3);
    insert(0);
  endtask

  task expect_hosts(string text);
    quiet_point(text);
    foreach (hosts[i]) begin
      if (present[i]) expect_route(v6_key(vrf, hosts[i]), 1'b1, 1'b1, host_hop[i]);
      else expect_route(v6_key(vrf, hosts[i]), 1'b1, 1'b0, default_hop);
      expect_route(v6_key(vrf, hosts[i] ^ 128'h1), 1'b1, 1'b0, default_hop);
    end
    env.expect_register(RegHostRoutes, placed_count(), "HOST_ROUTES");
    step($sformatf("%s: every host looked up", text));
  endtask

  task run();
    fhd_h3_ref::vector_q_t colliding;
    key_item keys[$];
    void'($value$plusargs("rounds=%d", rounds));
    start_watchdog();
    watch();
    vrf = 600 + $urandom_range(99);
    default_hop = take_hop();
    env.route_insert(vrf, 1'b1, 128'h0, 0, default_hop, StatusOk);

    // Five addresses on one row in each way, from the published hash
    colliding = fhd_h3_ref::host_collide(10'(vrf), fhd_key_gen::random_addr(), 5);
    check(colliding.size() == 5, $sformatf("hash reference: only %0d colliding host addresses",
                                           colliding.size()));
    if (colliding.size() < 5) return;
    foreach (hosts[i]) hosts[i] = colliding[i][127:0];
    progress($sformatf(
             "VRF %0d: five host routes on way 0 row %0d and way 1 row %0d",
             vrf,
             fhd_h3_ref::host_row(
                 10'(vrf), hosts[0], 0
             ),
             fhd_h3_ref::host_row(
                 10'(vrf), hosts[0], 1
             )
             ));
    wait_commands();

    foreach (hosts[i]) begin
      keys.push_back(v6_key(vrf, hosts[i]));
      keys.push_back(v6_key(vrf, hosts[i]));
      keys.push_back(v6_key(vrf, hosts[i] ^ (128'h1 << 64)));
    end
    for (int round = 0; round < rounds; round++)
    for (int phase = 0; phase < 3; phase++) begin
      int first = env.last_command();
      flood(keys);
      env.cycles(50);
      if (phase == 1) held_batch_start();
      if (phase == 2) env.set_cpl_backpressure(60);
      batches();
      if (phase == 1) held_batch_end(30);
      wait_commands();
      env.set_cpl_backpressure(0);
      drain_results();
      expect_hosts($sformatf(
                   "round %0d, phase %0d: %0d host commands back to back",
                   round,
                   phase,
                   env.last_command() - first
                   ));
    end
    foreach (completions[i])
      check(completions[i][54:49] == 0, $sformatf(
            "host command made cuckoo moves on a bucket pair whose residents have no other row: %016h",
            completions[i]
            ));
    stop_flood();
    step("done");
  endtask
endclass

// Merging allocator under random churn

// Random inserts and deletes in a few VRFs at full lookup load, each followed by its release, the
// free words of every pool and the route counts
class fhd_alloc_merge_churn extends fhd_alloc_merge_base;
  int table_size = 600;
  int churn_commands = 1000;
  int command_limit = 20000;
  int churn_vrfs[$];
  route_entry recent[$];

  // With +wide_roots IPv6 routes start anywhere, so root arrays reach 64 entries and a pool-1
  // delete can draw its reserve, which the check after the churn does not allow for
  bit wide_roots = $test$plusargs("wide_roots");
  int inserts;
  int deletes;

  function new(string name = "alloc_merge_churn");
    super.new(name);
    strict_no_space = 1'b0;
    settle_cycles = 200;
  endfunction

  // Random route, most of them below a recent one, so that arrays of every level grow and
  // shrink and skip rows split and merge. IPv6 routes start under four /6 prefixes, which keeps
  // every root array in pool 1 at four entries or fewer.
  function route_entry random_route();
    route_entry route;
    bit v6 = 1'($urandom_range(1));
    bit [127:0] addr = fhd_key_gen::random_addr();
    int length = v6 ? 6 + $urandom_range(42) : 4 + $urandom_range(20);
    if (!wide_roots) addr[127:122] = 6'($urandom_range(3));
    route.vrf = 10'(churn_vrfs[$urandom_range(churn_vrfs.size()-1)]);
    if (recent.size() > 0 && $urandom_range(3) != 0) begin
      route_entry base = recent[$urandom_range(recent.size()-1)];
      int longest_length = base.v6 ? MaxLenV6 : MaxLenV4;
      if (base.length < longest_length) begin
        v6 = base.v6;
        route.vrf = base.vrf;
        length = base.length + 1 + $urandom_range(v6 ? 11 : 5);
        if (length > longest_length) length = longest_length;
        addr = (addr & ~fhd_model::prefix_mask(v6, base.length)) | base.prefix;
      end
    end
    route.v6 = v6;
    route.length = length;
    route.prefix = fhd_model::family_addr(v6, addr) & fhd_model::prefix_mask(v6, length);
    recent.push_back(route);
    if (recent.size() > 32) void'(recent.pop_front());
    return route;
  endfunction

  // Queue one random insert or delete of a live route
  task queue_random(bit filling, int delete_status = StatusOk);
    route_entry live[$];
    env.model.live_routes(live);
    if (live.size() == 0 || filling || $urandom_range(99) < 50) begin
      route_entry route = random_route();
      env.route_insert(route.vrf, route.v6, with_junk(route.v6, route.prefix, route.length),
                       route.length, $urandom_range((1 << 20) - 1));
      inserts++;
    end else begin
      route_entry target = live[$urandom_range(live.size()-1)];
      env.route_delete(target.vrf, target.v6, with_junk(target.v6, target.prefix, target.length),
                       target.length, delete_status);
      deletes++;
    end
  endtask

  // One random command, then every check once its blocks are released
  task churn_step(bit filling);
    int index;
    int taken;
    queue_random(filling);
    index = env.last_command();

    // Each command has its own cycle limit
    wait_commands(command_limit);
    taken = env.update_time(index);
    if (taken > longest) begin
      longest = taken;
      longest_text = env.scoreboard.commands[index-1].describe();
    end
    check(taken <= update_limit, $sformatf(
          "%s took %0d cycles, over the %0d-cycle limit",
          env.scoreboard.commands[index-1].describe(),
          taken,
          update_limit
          ));
    while (env.sys.cycle - env.scoreboard.presented[$] < settle_cycles) @(posedge env.sys.clk);
    scan_no_space();
    env.check_pools(free_words);
    pool_checks++;
    env.check_route_counts();
    trim();
  endtask

  // Delete every route, after which every pool must read as after reset
  task empty_table();
    route_entry live[$];
    env.model.live_routes(live);
    progress($sformatf("deleting all %0d routes", live.size()));
    foreach (live[i]) begin
      throttle(4);
      env.route_delete(live[i].vrf, live[i].v6, with_junk(live[i].v6, live[i].prefix,
                                                         live[i].length), live[i].length,
                       StatusOk);
    end
    wait_commands();
    while (env.sys.cycle - env.scoreboard.presented[$] < settle_cycles) @(posedge env.sys.clk);
    scan_no_space();
    env.check_pools(free_words);
    for (int p = 0; p < PoolCount; p++)
      check(free_words[p] == PoolResetFree[p], $sformatf(
            "POOL_FREE[%0d] reads %0d with no route, %0d after reset", p, free_words[p],
            PoolResetFree[p]));
    trim();
  endtask

  // Fill until the table size or the tenth refusal, then insert and delete at random, so the
  // table stays near the level at which a small pool refuses
  task churn(int commands);
    bit filling = 1'b1;
    int refused_before = no_space_count;
    recent.delete();
    traffic(churn_vrfs);
    progress($sformatf("%0d random commands up to %0d routes in VRFs %p at full lookup load",
                       commands, table_size, churn_vrfs));
    for (int i = 1; i <= commands; i++) begin
      churn_step(filling);
      if (filling && (no_space_count >= refused_before + 10 ||
                      env.model.routes_v4 + env.model.routes_v6 >= table_size))
      begin
        filling = 1'b0;
        progress($sformatf("churn from %0d routes after %0d commands, POOL_FREE%s",
                           env.model.routes_v4 + env.model.routes_v6, i, pool_text()));
      end
      if (i % 100 == 0 || i == commands)
        progress($sformatf(
                 "%0d commands, %0d routes, %0d NO_SPACE (%0d with enough free words), POOL_FREE%s",
                 i,
                 env.model.routes_v4 + env.model.routes_v6,
                 no_space_count,
                 fragmented_count,
                 pool_text()
                 ));
    end
  endtask

  task run();
    int wide;
    if (!reduced_bench()) return;
    void'($value$plusargs("routes=%d", table_size));
    void'($value$plusargs("commands=%d", churn_commands));
    churn_vrfs = '{1, 2, 3 + $urandom_range(500)};
    churn(churn_commands);
    empty_table();
    progress($sformatf("%0d inserts, %0d deletes, longest update %0d cycles (%s)", inserts, deletes,
                       longest, longest_text));

    // Pool 1 never fills here, so no delete drew its reserve, and once every block is released
    // it must take the arrays of a pool fresh from reset
    env.stop_traffic();
    start();
    build(wide, 54, "54-entry array in pool 1 after the churn");
    finish();
  endtask
endclass

// Reset while neighbours are being released and merged, then the same layouts and churn again
class fhd_alloc_merge_reset extends fhd_alloc_merge_churn;
  int top_row;
  function new(string name = "alloc_merge_reset");
    super.new(name);
    churn_commands = 300;
  endfunction

  // Five one-word blocks at the top of a full pool, the middle three released back to back
  task release_three(output int first_index);
    int row[5];
    int status;
    fill(5);
    foreach (row[i]) build(row[i], 1);
    top_row = row[4];
    flood_probes();
    queue_change(row[1], -1, status);
    first_index = env.last_command();
    queue_change(row[3], -1, status);
    queue_change(row[2], -1, status);
  endtask

  task run();
    int first;
    int delay;
    int after_reset[PoolCount];
    int probe2;
    int probe3;
    if (!reduced_bench()) return;
    start();
    build(probe2, 2);
    release_three(first);

    // Reset between the first release and the last merge
    while (env.scoreboard.completed < first) @(posedge env.sys.clk);
    delay = 60 + $urandom_range(60);
    repeat (delay) @(posedge env.sys.clk);
    progress($sformatf("reset %0d cycles after the first delete completed, %0d of %0d deletes done",
                       delay, env.scoreboard.completed - first + 1, 3));
    stop_flood();
    env.reset_dut(16);

    // Nothing survives the reset
    restart();
    read_all(after_reset);
    for (int p = 0; p < PoolCount; p++)
      check(after_reset[p] == PoolResetFree[p], $sformatf(
            "POOL_FREE[%0d] reads %0d after the reset, %0d expected", p, after_reset[p],
            PoolResetFree[p]));

    // The same layout merges again, with the old tags still in memory, and the top block then
    // lowers the bump pointer past the merged block, just below the reserve
    build(probe3, 3);
    release_three(first);
    settle();
    probe_all();
    compare_all();
    shrink(top_row, "release the block below the reserve, above the merged block");
    expect_merge(top_row, 5, "bump lowered past the merged block");
    grow(probe3, "class 4 fits the lowered region");
    stop_flood();

    // Random churn over the same memory, then a reset in the middle of a burst of commands
    empty_table();
    churn_vrfs = '{next_vrf, next_vrf + 1, next_vrf + 2};
    churn(churn_commands);
    for (int i = 0; i < 6; i++) queue_random(1'b0, StatusAny);
    delay = 50 + $urandom_range(400);
    repeat (delay) @(posedge env.sys.clk);
    progress($sformatf("reset in a burst of 6 commands, %0d cycles in, %0d of them completed",
                       delay, env.scoreboard.completed - (env.scoreboard.commands.size() - 6)));
    env.stop_traffic();
    env.reset_dut(16);
    restart();
    read_all(after_reset);
    for (int p = 0; p < PoolCount; p++)
      check(after_reset[p] == PoolResetFree[p], $sformatf(
            "POOL_FREE[%0d] reads %0d after the reset in churn, %0d expected", p, after_reset[p],
            PoolResetFree[p]));

    // A reserve draw and refill, and releases beside the reserve block, over the old tags
    reserve_layout();
    finish();
  endtask
endclass

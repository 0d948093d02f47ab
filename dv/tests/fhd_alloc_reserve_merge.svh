// Delete reserve drawn by skip chain merges

// A delete that leaves a node other than a root with no prefix and one regular child merges the
// node into a skip row, and the child needs a one-row block of its own level unless it has one
// already. The test fills that level's pool until no word is free, so such a delete has to draw
// the delete reserve, and the block that it unlinks in the same pool must refill it. Each owner
// is one node at the level above the pool, alone in a VRF of its own, whose children are
// regular nodes in the pool.
class fhd_alloc_reserve_merge extends fhd_route_step_base;
  int pool = 7;
  int vrf_base;
  bit [127:0] region;
  fhd_merge_shadow shadow;
  bit layout_known = 1'b1;
  int settle_cycles = 400;
  int hang_limit = 20000;
  bit hung;
  int children[int];
  bit has_prefix[int];
  int next_owner;
  bit filling;
  int reserve_deletes;

  function new(string name = "alloc_reserve_merge");
    super.new(name);
    strict_no_space = 1'b0;
  endfunction

  // Prefix lengths of an owner node and of its children, one bit past the level boundary so
  // that no prefix is a /48
  function int node_length();
    return 6 * (pool - 1) + 1;
  endfunction

  // Odd children of level 10 are /66s, which level 10 holds beside its internal prefixes
  function int child_length(int child);
    return (pool == 10 && child % 2 == 1) ? 66 : 6 * pool + 1;
  endfunction

  // A child two levels further down, so that the owner's array holds a skip row to it
  function int deep_length();
    return (pool <= 8) ? child_length(0) + 12 : child_length(1);
  endfunction

  function int vrf_of(int owner);
    return vrf_base + owner;
  endfunction

  function bit [127:0] child_addr(int child);
    bit [127:0] addr = region;
    addr[127-6*(pool-1)-:6] = 6'(child);
    return addr;
  endfunction

  // Array of an owner in the pool under test: its children, or none
  function int array_entries(int owner);
    return children.exists(owner) ? children[owner] : 0;
  endfunction

  // Wait for the command, or give up on a hang
  task wait_or_hang(int index);
    longint started = env.sys.cycle;
    while (env.scoreboard.completed < index && env.sys.cycle - started < hang_limit)
      @(posedge env.sys.clk);
    if (env.scoreboard.completed >= index) return;
    hung = 1'b1;
    check(1'b0, $sformatf(
          "%s has not completed %0d cycles after it was queued",
          env.scoreboard.commands[index-1].describe(),
          hang_limit
          ));
  endtask

  // One route command of an owner with the status the expected layout gives, then its release,
  // the probes and every pool. A child of -1 names the owner's own prefix.
  task command(bit [7:0] opcode, int owner, int child, string what = "", bit deep = 1'b0);
    int vrf = vrf_of(owner);
    int length = (child < 0) ? node_length() : deep ? deep_length() : child_length(child);
    bit [127:0] addr = (child < 0) ? region : child_addr(child);
    int entries_before = array_entries(owner);
    int entries_after = entries_before;
    bit changes = 1'b0;
    int expected = StatusOk;
    int index;
    int taken;
    fhd_merge_shadow previous;
    if (hung) return;

    // Predict the pool-level change of the command
    if (child >= 0) begin
      entries_after = (opcode == OpRouteInsert) ? entries_before + 1 : entries_before - 1;
      changes = 1'b1;
    end else if (opcode == OpRouteDelete && entries_before == 1) begin
      changes = 1'b1;
    end
    previous = shadow.copy();
    if (changes && layout_known && !shadow.change(owner, entries_after, opcode == OpRouteDelete))
      expected = StatusNoSpace;

    // Send it under the flood of probes
    if (opcode == OpRouteInsert && expected == StatusOk && (!filling || child < 2))
      add_prefix_keys(vrf, 1'b1, addr, length);
    if (opcode == OpRouteInsert)
      env.route_insert(vrf, 1'b1, with_junk(1'b1, addr, length), length,
                       'h8_0000 | (owner << 7) | (child & 'h7f),
                       layout_known ? expected : StatusAny);
    else env.route_delete(vrf, 1'b1, with_junk(1'b1, addr, length), length, StatusOk);
    index = env.last_command();
    wait_or_hang(index);
    if (hung) return;
    taken = env.update_time(index);
    steps++;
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

    // Follow what the block did
    if (env.model.changed[index]) begin
      if (child >= 0) begin
        if (entries_after > 0) children[owner] = entries_after;
        else children.delete(owner);
      end else if (opcode == OpRouteInsert) has_prefix[owner] = 1'b1;
      else has_prefix.delete(owner);
      if (layout_known && expected != StatusOk) begin
        layout_known = 1'b0;
        progress("the block took an insert that the expected layout refuses; layout checks stop");
      end
    end else if (layout_known && expected == StatusOk) begin
      shadow = previous;
      progress("the block refused an insert that the expected layout takes; layout put back");
    end

    // Releases, probes and pools
    while (env.sys.cycle - env.scoreboard.presented[$] < settle_cycles) @(posedge env.sys.clk);
    shadow.settle();
    probe_all();
    compare_model();
    if (layout_known)
      check(free_words[pool] == shadow.free_words(), $sformatf(
            "after %s, POOL_FREE[%0d] reads %0d, the expected layout holds %0d free words (%s)",
            env.scoreboard.commands[index-1].describe(),
            pool,
            free_words[pool],
            shadow.free_words(),
            shadow.describe()
            ));
    if (what != "")
      progress($sformatf(
               "%s: owner %0d now %0d children%s, %s in %0d cycles, POOL_FREE[%0d] %0d, %s",
               what,
               owner,
               array_entries(
                   owner
               ),
               has_prefix.exists(
                   owner
               ) ? " and a prefix" : "",
               env.model.changed[index] ? "OK" : "refused",
               taken,
               pool,
               free_words[pool],
               shadow.describe()
               ));
  endtask

  // A new owner with or without its prefix and the given number of children. Every string
  // handed to a task is held in a variable first, because a string expression built inside the
  // call of a task that waits crashed the simulation with a free of an invalid pointer.
  task build(output int owner, input bit prefix, input int size, input string what = "");
    string label = "";
    owner = next_owner++;
    if (prefix) command(OpRouteInsert, owner, -1, label);
    for (int c = 0; c < size; c++) begin
      if (c == size - 1) label = what;
      command(OpRouteInsert, owner, c, label);
    end
  endtask

  // Largest array that a fresh owner can grow to from nothing in the expected layout
  function int largest_fit();
    int sizes[$] = '{53, 43, 35, 28, 23, 19, 16, 13, 11, 9, 8, 7, 6, 5, 4, 3, 2, 1};
    foreach (sizes[i]) begin
      fhd_merge_shadow trial = shadow.copy();
      bit fits = sizes[i] <= trial.free_words();
      for (int n = 1; n <= sizes[i] && fits; n++) begin
        fits = trial.change(-1, n, 1'b0);
        trial.settle();
      end
      if (fits) return sizes[i];
    end
    return 0;
  endfunction

  // Owners with arrays of whole classes until no word of the pool is free
  task fill();
    int owner;
    int size = largest_fit();
    filling = 1'b1;
    while (size > 0 && !hung && layout_known) begin
      string label = $sformatf("fill array of %0d", size);
      build(owner, 1'b1, size, label);
      size = largest_fit();
    end
    filling = 1'b0;
    if (hung) return;
    check(free_words[pool] == 0, $sformatf(
          "POOL_FREE[%0d] reads %0d after the fill, expected 0", pool, free_words[pool]));
  endtask

  // A delete that must draw the reserve, and whether the layout agrees
  task reserve_delete(int owner, int child, string what, bit deep = 1'b0);
    reserve_deletes++;
    command(OpRouteDelete, owner, child, what, deep);
  endtask

  // Delete every route, after which every pool must read as after reset with its reserve whole
  task empty_table();
    route_entry live[$];
    env.model.live_routes(live);
    progress($sformatf("deleting all %0d routes", live.size()));
    foreach (live[i]) begin
      throttle(4);
      env.route_delete(live[i].vrf, live[i].v6, with_junk(live[i].v6, live[i].prefix, live[i].length
                       ), live[i].length, StatusOk);
    end
    wait_commands(hang_limit * 4);
    if (env.scoreboard.completed < env.scoreboard.commands.size()) begin
      hung = 1'b1;
      return;
    end
    while (env.sys.cycle - env.scoreboard.presented[$] < settle_cycles) @(posedge env.sys.clk);
    compare_model();
    for (int p = 0; p < PoolCount; p++)
      check(free_words[p] == PoolResetFree[p], $sformatf(
            "POOL_FREE[%0d] reads %0d with no route, %0d after reset",
            p,
            free_words[p],
            PoolResetFree[p]
            ));
  endtask

  function bit reduced_bench();
`ifdef FHD_REDUCED
    return 1'b1;
`else
    check(1'b0, "this test needs the reduced-size testbench (make tb-reduced)");
    return 1'b0;
`endif
  endfunction

  // Forget the pool before and start on the next one
  task restart(int next_pool);
    pool = next_pool;
    vrf_base = 100 + $urandom_range(300);
    region = fhd_key_gen::random_addr() & fhd_model::prefix_mask(1'b1, 6 * (pool - 1));
    shadow = new(pool, PoolResetFree[pool]);
    layout_known = 1'b1;
    hung = 1'b0;
    children.delete();
    has_prefix.delete();
    probe_keys.delete();
    next_owner = 0;
    scanned = 0;
    reserve_deletes = 0;
  endtask

  // The whole sequence at one pool
  task one_pool();
    int merge_a[3];
    int merge_b[2];
    int merge_c[2];
    int shrink[2];
    int grow3;
    int single[3];
    string label = "";
    progress($sformatf(
             "pool %0d, owners at level %0d in VRFs from %0d, region %032h/%0d, %0d words for inserts",
             pool,
             pool - 1,
             vrf_base,
             region,
             6 * (pool - 1),
             shadow.limit
             ));

    // Nodes for the merges and the shrinks, then fill arrays until the pool has no free word
    foreach (merge_b[i]) build(merge_b[i], 1'b0, 2, "two children and no prefix");
    foreach (merge_a[i]) build(merge_a[i], 1'b1, 1, "prefix and one child");
    foreach (merge_c[i]) begin
      merge_c[i] = next_owner++;
      command(OpRouteInsert, merge_c[i], 0, label);
      label = "a child and a skip row to a deeper one, no prefix";
      command(OpRouteInsert, merge_c[i], 1, label, 1'b1);
      label = "";
    end
    foreach (shrink[i]) build(shrink[i], 1'b1, 5, "five children");
    build(grow3, 1'b1, 3, "three children");
    foreach (single[i]) build(single[i], 1'b1, 0, "prefix alone");
    fill();
    flood_probes();
    progress($sformatf("pool %0d full, POOL_FREE%s", pool, pool_text()));

    // A node with two children and no prefix loses one. The merge draws reserve class 1, which
    // the node's class-2 array refills, and its second word is freed.
    reserve_delete(merge_b[0], 1, "merge of a node left with one child, at a full pool");
    command(OpRouteInsert, single[0], 0, "one-row array takes the word left by the refill");
    reserve_delete(merge_b[1], 1, "second merge, which needs the refilled class-1 reserve");

    // Shrinks from five to four draw reserve class 4 twice, with an insert of class 4 between
    command(OpRouteInsert, grow3, 3, "class-4 array must be refused");
    reserve_delete(shrink[0], 4, "shrink from 5 to 4 at a full pool");
    command(OpRouteInsert, grow3, 3, "class-4 array must still be refused");
    reserve_delete(shrink[1], 4, "second shrink from 5 to 4, which needs the refilled reserve");

    // The deeper route under a skip row goes, and the node keeps one regular child
    fill();
    flood_probes();
    reserve_delete(merge_c[0], 1, "merge after the delete of a route below a skip row", 1'b1);
    command(OpRouteInsert, single[1], 0, "one-row array takes the word left by the refill");
    reserve_delete(merge_c[1], 1, "second merge below a skip row, at a full pool", 1'b1);

    // The prefix of a node with one child goes, and the node merges with its child already in a
    // one-row block
    fill();
    flood_probes();
    reserve_delete(merge_a[0], -1, "merge of a node that keeps one child, at a full pool");
    command(OpRouteInsert, single[2], 0, "one-row array must be refused at a full pool");
    reserve_delete(merge_a[1], -1, "second merge, which needs the refilled class-1 reserve");
    reserve_delete(merge_a[2], -1, "third merge, with the reserve refilled again");
    if (!hung) empty_table();
  endtask

  task run();
    int pools[$];
    int only;
    int failed_before;
    string verdicts = "";
    string verdict;
    if (!reduced_bench()) return;
    if ($value$plusargs("pool=%d", only)) pools = '{only};
    else for (int p = 2; p <= 10; p++) pools.push_back(p);
    env.set_cpl_backpressure(0);

    // Each pool from reset, so that a hang in one leaves the others to run
    foreach (pools[i]) begin
      if (pools[i] < 2 || pools[i] > 10) begin
        check(1'b0, $sformatf("pool %0d: a chain merge copies into pools 2 to 10 only", pools[i]));
        continue;
      end
      if (i > 0) begin
        stop_flood();
        env.reset_dut(16);
      end
      restart(pools[i]);
      failed_before = env.errors();
      one_pool();
      if (env.errors() == failed_before) verdict = "passed";
      else verdict = $sformatf("%0d failed checks", env.errors() - failed_before);
      if (hung) verdict = {verdict, " and a hung delete"};
      verdicts = {verdicts, $sformatf(" pool %0d %s;", pool, verdict)};
      progress($sformatf(
               "pool %0d done, %0d deletes at a full pool, %0d failed checks",
               pool,
               reserve_deletes,
               env.errors() - failed_before
               ));
    end

    // Clear a hung command before the closing checks
    if (hung) begin
      stop_flood();
      env.reset_dut(16);
      restart(pool);
    end
    progress({"by pool:", verdicts});
    finish_steps();
  endtask
endclass

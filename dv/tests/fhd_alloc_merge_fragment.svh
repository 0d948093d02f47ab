// Merging allocator churn with the free blocks followed at word level

// Word-level replay of the specified allocator over the block's own commands, counting what
// every take and release does in each pool. The block's addresses are not visible at the ports,
// so these counts describe the specified allocator on the same commands, not the block itself.
class fhd_fragment_usage extends fhd_trie_usage;
  longint splits[CapacityPools];
  longint merged_below[CapacityPools];
  longint merged_above[CapacityPools];
  longint lowered[CapacityPools];
  longint releases[CapacityPools];
  int most_blocks[CapacityPools];
  int most_blocks_free[CapacityPools];

  function new();
    super.new();
    foreach (splits[p]) begin
      splits[p] = 0;
      merged_below[p] = 0;
      merged_above[p] = 0;
      lowered[p] = 0;
      releases[p] = 0;
      most_blocks[p] = 0;
      most_blocks_free[p] = 0;
    end
  endfunction

  // Say what a take will do, before it is done
  function void note_take(int pool, int size_class);
    fhd_pool_shadow shadow = pools[pool];
    longint words = CapacityClassWords[size_class];
    if (shadow.list_blocks[size_class] > 0) begin
      if (shadow.free_size[shadow.list_head[size_class]] > words) splits[pool]++;
      return;
    end
    if (shadow.never_used() >= words) return;
    for (int c = size_class + 1; c < CapacityClasses; c++)
    if (shadow.list_blocks[c] > 0) begin
      splits[pool]++;
      return;
    end
  endfunction

  // Say what a release will do, before it is done
  function void note_release(int pool, longint at, longint words);
    fhd_pool_shadow shadow = pools[pool];
    releases[pool]++;
    if (!shadow.carries_tags(words)) return;
    if (shadow.tail_head.exists(at - 1)) merged_below[pool]++;
    if (at + words == shadow.bump) lowered[pool]++;
    else if (shadow.free_size.exists(at + words) && shadow.carries_tags(shadow.free_size[at+words]))
      merged_above[pool]++;
  endfunction

  // The blocks of the last command as the base class applies them, with each step counted
  function void commit_counted(bit deleting);
    longint old_at[$];
    commands++;
    foreach (freed_blocks[i]) begin
      bit [76:0] owner = freed_blocks[i].owner;
      if (block_at.exists(owner)) begin
        old_at.push_back(block_at[owner]);
        block_at.delete(owner);
        block_words.delete(owner);
      end else old_at.push_back(CapacityNoBlock);
    end

    // Takes first, a delete drawing the reserve when no block fits
    foreach (taken_blocks[i]) begin
      int pool = taken_blocks[i].pool;
      int size_class = class_index(taken_blocks[i].entries);
      longint at;
      note_take(pool, size_class);
      at = pools[pool].take(size_class, order, tail_part);
      if (at == CapacityNoBlock && deleting) begin
        at = pools[pool].draw_reserve(size_class);
        if (at != CapacityNoBlock) begin
          reserve_drawn[pool] = size_class + 1;
          reserve_draws[pool]++;
        end
      end
      if (at == CapacityNoBlock) shadow_misses++;
      block_at[taken_blocks[i].owner] = at;
      block_words[taken_blocks[i].owner] = CapacityClassWords[size_class];
      needed[pool] += CapacityClassWords[size_class];
    end

    // Then the releases, the marked block refilling the reserve from its head
    foreach (freed_blocks[i]) begin
      int pool = freed_blocks[i].pool;
      int size_class = class_index(freed_blocks[i].entries);
      int drawn = reserve_drawn[pool] - 1;
      longint words = CapacityClassWords[size_class];
      needed[pool] -= words;
      if (old_at[i] == CapacityNoBlock) continue;
      if (drawn >= 0 && size_class >= drawn) begin
        longint head = CapacityClassWords[drawn];
        if (words > head) note_release(pool, old_at[i] + head, words - head);
        pools[pool].refill(old_at[i], words, drawn);
        reserve_drawn[pool] = 0;
      end else begin
        note_release(pool, old_at[i], words);
        pools[pool].give_back(old_at[i], words);
      end
    end
    foreach (reserve_drawn[p]) reserve_drawn[p] = 0;

    // Most free blocks seen at once
    foreach (pools[p])
    if (pools[p].free_size.size() > most_blocks[p]) begin
      most_blocks[p] = pools[p].free_size.size();
      most_blocks_free[p] = int'(pools[p].listed + pools[p].never_used());
    end
  endfunction

  // Whether a pool saw a split, a merge with each neighbour and free words in several blocks
  function bit fragmented(int pool);
    return splits[pool] > 0 && merged_below[pool] > 0 && merged_above[pool] > 0 &&
        most_blocks[pool] >= 3;
  endfunction

  function string pool_summary(int pool);
    return $sformatf(
        "pool %0d: %0d releases, %0d merged below, %0d merged above, %0d lowered the bump, %0d splits, %0d reserve draws, most free blocks %0d (%0d free words then), %0d free blocks now (%0d listed words, %0d never used)",
        pool,
        releases[pool],
        merged_below[pool],
        merged_above[pool],
        lowered[pool],
        splits[pool],
        reserve_draws[pool],
        most_blocks[pool],
        most_blocks_free[pool],
        pools[pool].free_size.size(),
        pools[pool].listed,
        pools[pool].never_used()
    );
  endfunction
endclass

// Random churn near the level at which a small pool refuses, every command checked against the
// model and every pool, with the replay reporting how far the free words fragmented
class fhd_alloc_merge_fragment extends fhd_alloc_merge_churn;
  fhd_fragment_usage replay;
  int followed;
  int disagreements;
  int replay_refusals;

  function new(string name = "alloc_merge_fragment");
    super.new(name);
    churn_commands = 3000;
  endfunction

  // Start the replay from the pools as reset leaves them
  task start_replay();
    longint reset_free[CapacityPools];
    bit [31:0] data;
    for (int p = 0; p < CapacityPools; p++) begin
      env.axil_read(RegPoolFree + 12'(4 * p), data);
      reset_free[p] = longint'(data);
    end
    replay = new();
    replay.set_pools(reset_free);
  endtask

  // Replay every completed route command, and compare each insert's status with the replay's
  function void follow();
    while (followed < env.scoreboard.completed) begin
      fhd_command c = env.scoreboard.commands[followed];
      capacity_route r;
      bit [CapacityPools-1:0] short;
      bit doubled;
      bit block_ok;
      followed++;
      if (c.opcode != OpRouteInsert && c.opcode != OpRouteDelete) continue;
      block_ok = env.model.changed[followed];
      r = fhd_skip_tracker::from_command(c);
      if (c.opcode == OpRouteDelete) begin
        if (!block_ok) continue;
        replay.change(r, 1'b0);
        replay.commit_counted(1'b1);
        continue;
      end
      if (!block_ok && env.model.route_present(c.v6, c.vrf, c.prefix_length, c.addr, followed - 1))
        continue;
      replay.change(r, 1'b1);
      short = replay.short_pools(doubled);
      if (short != '0) replay_refusals++;
      if ((short == '0) != block_ok) begin
        disagreements++;
        if (disagreements <= 5)
          progress($sformatf(
                   "the replay %s %s, the block %s it (pools short %03h)",
                   (short == '0) ? "takes" : "refuses",
                   c.describe(),
                   block_ok ? "took" : "refused",
                   short
                   ));
      end
      if (block_ok) replay.commit_counted(1'b0);
      else begin
        trie_node_id path[TrieLevels];
        int leaf = fhd_trie_shape::route_path(r.v6, r.vrf, r.length, r.prefix, path);
        replay.shrink(path, leaf);
      end
    end
  endfunction

  // The churn of the base test with the replay following every command
  task churn_followed(int commands);
    bit filling = 1'b1;
    int refused_before = no_space_count;
    recent.delete();
    traffic(churn_vrfs);
    progress($sformatf(
             "%0d random commands up to %0d routes in VRFs %p at full lookup load",
             commands,
             table_size,
             churn_vrfs
             ));
    for (int i = 1; i <= commands; i++) begin
      churn_step(filling);
      follow();
      if (filling && (no_space_count >= refused_before + 10 ||
                      env.model.routes_v4 + env.model.routes_v6 >= table_size))
      begin
        filling = 1'b0;
        progress($sformatf(
                 "churn from %0d routes after %0d commands, POOL_FREE%s",
                 env.model.routes_v4 + env.model.routes_v6,
                 i,
                 pool_text()
                 ));
      end
      if (i % 500 == 0 || i == commands)
        progress($sformatf(
                 "%0d commands, %0d routes, %0d NO_SPACE (%0d with enough free words), replay refused %0d and disagreed %0d times, POOL_FREE%s",
                 i,
                 env.model.routes_v4 + env.model.routes_v6,
                 no_space_count,
                 fragmented_count,
                 replay_refusals,
                 disagreements,
                 pool_text()
                 ));
    end
  endtask

  task run();
    int reached = 0;
    if (!reduced_bench()) return;
    void'($value$plusargs("routes=%d", table_size));
    void'($value$plusargs("commands=%d", churn_commands));
    start_replay();
    churn_vrfs = '{1, 2, 3 + $urandom_range(500)};
    churn_followed(churn_commands);

    // Fragmentation of each node pool in the replay
    for (int p = 1; p < CapacityResultPool; p++) begin
      progress(replay.pool_summary(p));
      if (replay.fragmented(p)) reached++;
    end
    progress(replay.pool_summary(CapacityResultPool));
    progress($sformatf(
             "%0d of the 10 node pools split a block, merged with the block below and the block above, and held 3 or more free blocks at once",
             reached
             ));
    check(reached > 0, "no node pool fragmented in the replay of the churn");
    for (int p = 0; p < CapacityPools; p++)
      check(replay.pool_faults(p) == 0, $sformatf(
            "testbench: replay of pool %0d has %0d faults", p, replay.pool_faults(p)));
    check(replay.shadow_misses == 0, $sformatf(
          "testbench: the replay had no block for %0d takes", replay.shadow_misses));
    progress($sformatf(
             "replay and block disagreed on %0d of %0d inserts; the replay does not copy a surviving node on a merge, so it is a guide, not a check",
             disagreements,
             inserts
             ));

    empty_table();
    follow();
    progress($sformatf(
             "%0d inserts, %0d deletes, longest update %0d cycles (%s)",
             inserts,
             deletes,
             longest,
             longest_text
             ));
    finish();
  endtask
endclass

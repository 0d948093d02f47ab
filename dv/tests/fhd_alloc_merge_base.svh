// Merging allocator tests, shared parts

// Expected layout of one node pool under the specified allocator. Free blocks sit on lists by
// size range, list k holding sizes from class k up to the next class, and the list of the
// largest class every larger block. A take tries the request's own list, then the never-used region, then the
// smallest non-empty list above; a block larger than the request gives the request its head and
// keeps the tail as one free block. A release merges with a free block below and above, and a
// block that ends at the bump pointer lowers it instead. Words are counted from the first word
// an insert may take, so the layout does not depend on where the reserve was carved.
class fhd_merge_shadow;
  static int TopList = fhd_trie_shape::class_index(66);
  int pool;
  int limit;
  int bump;
  int free_size[int];
  int free_lists[ClassCount][$];

  // Live block of each owner, and its class
  int owner_start[int];
  int owner_class[int];

  // Owners whose reserve block is drawn, and reserve blocks refilled into the layout
  bit from_reserve[int];
  int refilled[int];
  int drawn_class;

  // Releases due, each a block and the reserve class it refills, -1 for none
  int due_start[$];
  int due_class[$];
  int due_refill[$];
  int due_owner[$];

  // What each release of the last settle did: bit 0 merged below, 1 above, 2 lowered the bump
  int merged[int];

  function new(int pool, int limit);
    this.pool  = pool;
    this.limit = limit;
    bump = 0;
    drawn_class = -1;
  endfunction

  // The top list of a node pool is that of its largest class, 66 words
  static function int list_of(int words);
    int k = 0;
    foreach (SizeClasses[c]) if (SizeClasses[c] <= words) k = c;
    return (k > TopList) ? TopList : k;
  endfunction

  // Free block bookkeeping
  function void list_block(int start, int words);
    free_size[start] = words;
    free_lists[list_of(words)].push_front(start);
  endfunction

  function void unlist_block(int start);
    int k = list_of(free_size[start]);
    foreach (free_lists[k][i])
    if (free_lists[k][i] == start) begin
      free_lists[k].delete(i);
      break;
    end
    free_size.delete(start);
  endfunction

  function int block_ending_at(int word);
    foreach (free_size[start]) if (start + free_size[start] == word) return start;
    return -1;
  endfunction

  // Start of the block a request of class c would get, -1 when none
  function int find(int c, output int from);
    int words = SizeClasses[c];
    from = -1;
    if (free_lists[c].size() > 0) begin
      from = free_lists[c][0];
      return from;
    end
    if (bump + words <= limit) return bump;
    for (int k = c + 1; k <= TopList; k++)
    if (free_lists[k].size() > 0) begin
      from = free_lists[k][0];
      return from;
    end
    return -1;
  endfunction

  function bit can_take(int c);
    int from;
    return find(c, from) >= 0;
  endfunction

  function int take(int c);
    int from;
    int start = find(c, from);
    int words = SizeClasses[c];
    int size;
    if (start < 0) return -1;
    if (from < 0) begin
      bump += words;
      return start;
    end
    size = free_size[from];
    unlist_block(from);
    if (size > words) list_block(from + words, size - words);
    return start;
  endfunction

  // Release one block now, and say how it merged
  function int release_block(int start, int words);
    int how = 0;
    int below = (start > 0) ? block_ending_at(start) : -1;
    if (below >= 0) begin
      words += free_size[below];
      unlist_block(below);
      start = below;
      how |= 1;
    end
    if (start + words == bump) begin
      bump = start;
      return how | 4;
    end
    if (free_size.exists(start + words)) begin
      int above = start + words;
      words += free_size[above];
      unlist_block(above);
      how |= 2;
    end
    list_block(start, words);
    return how;
  endfunction

  // The owner's array changes to the given entries: a new block first, then the old one is due.
  // A delete that finds no ordinary block draws the reserve of its class. Returns 0 when an
  // insert is refused, and then nothing has changed.
  function bit change(int owner, int entries, bit deleting);
    int start = -1;
    int c = -1;
    int refill = -1;
    if (entries > 0) begin
      c = fhd_trie_shape::class_index(entries);
      if (!deleting && !can_take(c)) return 1'b0;
      start = take(c);
    end
    if (owner_start.exists(owner)) begin
      if (start < 0 && entries > 0) refill = c;
      if (!from_reserve.exists(owner)) begin
        due_start.push_back(owner_start[owner]);
        due_class.push_back(owner_class[owner]);
        due_refill.push_back(refill);
        due_owner.push_back(owner);
      end
      from_reserve.delete(owner);
      owner_start.delete(owner);
      owner_class.delete(owner);
    end
    if (entries == 0) return 1'b1;
    owner_class[owner] = c;
    if (start >= 0) owner_start[owner] = start;
    else begin
      owner_start[owner] = -1;
      from_reserve[owner] = 1'b1;
    end
    return 1'b1;
  endfunction

  // Every due release, in the order the blocks were unlinked
  function void settle();
    merged.delete();
    foreach (due_start[i]) begin
      int words = SizeClasses[due_class[i]];
      int start = due_start[i];
      if (due_refill[i] >= 0) begin
        int head = SizeClasses[due_refill[i]];
        refilled[start] = head;
        start += head;
        words -= head;
      end
      merged[due_owner[i]] = (words > 0) ? release_block(start, words) : 0;
    end
    due_start.delete();
    due_class.delete();
    due_refill.delete();
    due_owner.delete();
  endfunction

  function fhd_merge_shadow copy();
    fhd_merge_shadow other = new(pool, limit);
    other.bump = bump;
    other.free_size = free_size;
    other.free_lists = free_lists;
    other.owner_start = owner_start;
    other.owner_class = owner_class;
    other.from_reserve = from_reserve;
    other.refilled = refilled;
    other.drawn_class = drawn_class;
    other.due_start = due_start;
    other.due_class = due_class;
    other.due_refill = due_refill;
    other.due_owner = due_owner;
    other.merged = merged;
    return other;
  endfunction

  function int free_words();
    int words = limit - bump;
    foreach (free_size[start]) words += free_size[start];
    return words;
  endfunction

  function string describe();
    string text = $sformatf("pool %0d: bump %0d of %0d, free", pool, bump, limit);
    foreach (free_size[start]) text = {text, $sformatf(" %0d+%0d", start, free_size[start])};
    if (free_size.size() == 0) text = {text, " none"};
    return text;
  endfunction
endclass

// Directed merge tests. Pool 1 holds the child array of every IPv6 root, so a VRF whose routes
// are IPv6 /6 prefixes with different top bits owns one pool-1 block of exactly that many
// entries, and the shadow follows every such block.
class fhd_alloc_merge_base extends fhd_route_step_base;
  int pool = 1;
  int settle_cycles = 400;
  fhd_merge_shadow shadow;
  int entries[int];
  int next_vrf = 1;
  int fillers[$];
  bit failed_premise;

  // Commands in flight with the status the layout gave them, and the layout before each
  bit layout_known = 1'b1;
  bit last_matched = 1'b1;
  bit rolled_back;
  int pending_index[$];
  int pending_vrf[$];
  int pending_size[$];
  int pending_status[$];
  fhd_merge_shadow pending_layout[$];

  // Refusals are predicted exactly by the layout, so free words alone prove nothing
  function new(string name);
    super.new(name);
    strict_no_space = 1'b0;
  endfunction

  function bit [127:0] top_prefix(int index);
    return {6'(index), 122'h0};
  endfunction

  function int new_vrf();
    return next_vrf++;
  endfunction

  // Wait until every release of the last command is done
  task settle();
    wait_commands();
    while (env.scoreboard.presented.size() > 0 &&
           env.sys.cycle - env.scoreboard.presented[$] < settle_cycles)
      @(posedge env.sys.clk);
    shadow.settle();
    reconcile();
  endtask

  // Pools, occupancy and refusal scan once the releases are done
  task compare_all();
    scan_no_space();
    env.check_pools(free_words);
    pool_checks++;
    env.check_route_counts();
    if (layout_known)
      check(free_words[pool] == shadow.free_words(), $sformatf(
          "POOL_FREE[%0d] %0d, expected layout holds %0d free words (%s)",
          pool,
          free_words[pool],
          shadow.free_words(),
          shadow.describe()
          ));
  endtask

  // Queue one route command on a VRF's array with the status the expected layout gives
  task queue_change(input int vrf, input int delta, output int status, input bit keys = 1'b1);
    int size = entries.exists(vrf) ? entries[vrf] : 0;
    int index = (delta > 0) ? size : size - 1;
    bit [127:0] addr = with_junk(1'b1, top_prefix(index), 6);
    pending_layout.push_back(shadow.copy());
    pending_vrf.push_back(vrf);
    pending_size.push_back(size);
    pending_index.push_back(env.last_command() + 1);
    pending_status.push_back((delta > 0 && !shadow.can_take(
                              fhd_trie_shape::class_index(size + 1))) ? StatusNoSpace : StatusOk);
    if (delta > 0) begin
      if (!shadow.change(vrf, size + 1, 1'b0)) begin
        env.route_insert(vrf, 1'b1, addr, 6, 'h1_0000 | (vrf << 6) | index, StatusNoSpace);
        status = StatusNoSpace;
        return;
      end
      env.route_insert(vrf, 1'b1, addr, 6, 'h1_0000 | (vrf << 6) | index, StatusOk);
      if (keys && size < 4) add_prefix_keys(vrf, 1'b1, top_prefix(index), 6);
      entries[vrf] = size + 1;
      status = StatusOk;
      return;
    end
    void'(shadow.change(vrf, size - 1, 1'b1));
    env.route_delete(vrf, 1'b1, addr, 6, StatusOk);
    entries[vrf] = size - 1;
    if (size == 1) entries.delete(vrf);
    status = StatusOk;
  endtask

  // Follow the block where it answered otherwise than the layout. A lone insert refused
  // against the layout puts the layout back as it was. Any other difference leaves the layout
  // unknown, and the test stops its layout steps.
  function void reconcile();
    last_matched = 1'b1;
    foreach (pending_index[i]) begin
      bit seen_ok = env.model.changed[pending_index[i]];
      bit expected_ok = pending_status[i] == StatusOk;
      int vrf = pending_vrf[i];
      if (seen_ok == expected_ok) continue;
      last_matched = 1'b0;
      if (pending_index.size() == 1 && expected_ok) begin
        shadow = pending_layout[i];
        rolled_back = 1'b1;
        if (pending_size[i] > 0) entries[vrf] = pending_size[i];
        else entries.delete(vrf);
        progress($sformatf("insert refused against the expected layout, layout put back: %s",
                           shadow.describe()));
        continue;
      end
      layout_known = 1'b0;
      entries[vrf] = pending_size[i] + 1;
      progress("the block took an insert that the layout refused; layout steps stop here");
    end
    pending_index.delete();
    pending_vrf.delete();
    pending_size.delete();
    pending_status.delete();
    pending_layout.delete();
  endfunction

  // One change, then the update time, probes, release and every comparison
  task change(int vrf, int delta, string what = "");
    int index;
    int status;
    int taken;
    if (!layout_known) return;
    queue_change(vrf, delta, status);
    index = env.last_command();
    wait_commands();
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
    settle();
    probe_all();
    compare_all();
    if (what != "")
      progress($sformatf("%s: VRF %0d to %0d entries, %s, %s", what, vrf, entries.exists(vrf) ?
                         entries[vrf] : 0, status_name(status), shadow.describe()));
  endtask

  task grow(int vrf, string what = "");
    change(vrf, 1, what);
  endtask

  task shrink(int vrf, string what = "");
    change(vrf, -1, what);
  endtask

  // A fresh VRF with an array of the given size
  task build(output int vrf, input int size, input string what = "");
    vrf = new_vrf();
    last_matched = 1'b1;
    for (int i = 0; i < size - 1 && last_matched; i++) grow(vrf);
    if (last_matched) grow(vrf, what);
  endtask

  // One-entry VRFs until the never-used region holds only the given words and no one-word
  // block is free, or with everything set until no block is free. They free nothing, so they go
  // back to back.
  task fill(int leave, bit everything = 1'b0);
    int count = 0;
    while (shadow.free_lists[0].size() > 0 || shadow.bump < shadow.limit - leave ||
           (everything && shadow.free_size.size() > 0)) begin
      int vrf = new_vrf();
      int status;
      throttle(4);
      queue_change(vrf, 1, status, 1'b0);
      if (status != StatusOk) break;
      fillers.push_back(vrf);
      count++;
    end
    settle();
    compare_all();
    progress($sformatf("%0d fillers, %s", count, shadow.describe()));
  endtask

  // Check a fact of the expected layout that the test relies on, unless the block has already
  // answered otherwise
  function void premise(bit condition, string what);
    if (!layout_known || rolled_back) return;
    if (!condition) failed_premise = 1'b1;
    check(condition, {"premise: ", what});
  endfunction

  // Check what the expected layout says a release did, so the test shows what it claims to
  function void expect_merge(int vrf, int how, string what);
    int seen = shadow.merged.exists(vrf) ? shadow.merged[vrf] : -1;
    if (seen == how || !layout_known || rolled_back) return;
    failed_premise = 1'b1;
    check(1'b0, $sformatf(
          "premise of %s: expected layout gives merge code %0d for VRF %0d, the test needs %0d (%s)",
          what,
          seen,
          vrf,
          how,
          shadow.describe()
          ));
  endfunction

  function void expect_adjacent(int lower, int upper, string what);
    int end_word = shadow.owner_start[lower] + SizeClasses[shadow.owner_class[lower]];
    if (end_word == shadow.owner_start[upper] || !layout_known || rolled_back) return;
    failed_premise = 1'b1;
    check(1'b0, $sformatf(
          "premise of %s: VRF %0d ends at %0d, VRF %0d starts at %0d",
          what,
          lower,
          end_word,
          upper,
          shadow.owner_start[upper]
          ));
  endfunction

  // Forget every layout and command after a reset
  task restart();
    shadow = new(pool, PoolResetFree[pool]);
    entries.delete();
    fillers.delete();
    probe_keys.delete();
    pending_index.delete();
    pending_vrf.delete();
    pending_size.delete();
    pending_status.delete();
    pending_layout.delete();
    layout_known = 1'b1;
    last_matched = 1'b1;
    rolled_back = 1'b0;
  endtask

  // Free words of every pool
  task read_all(output int words[PoolCount]);
    bit [31:0] data;
    for (int p = 0; p < PoolCount; p++) begin
      env.axil_read(RegPoolFree + 12'(4 * p), data);
      words[p] = int'(data);
    end
  endtask

  // Reset-size pools only: the layouts are built at the reduced sizes
  function bit reduced_bench();
`ifdef FHD_REDUCED
    return 1'b1;
`else
    check(1'b0, "this test needs the reduced-size testbench (make tb-reduced)");
    return 1'b0;
`endif
  endfunction

  // A three-entry array with a one-word block above it, in a full pool. Only a one-word block is
  // free, so the 3-to-2 delete draws reserve class 2. Its old block refills the reserve with its
  // head and releases its last word, which merges above. Then the block right below the
  // refilled reserve block is released.
  task reserve_layout();
    int shrinking;
    int above;
    int guard;
    int probe2;
    int below;
    build(shrinking, 3, "three-entry array");
    build(above, 1);
    build(guard, 1);
    build(probe2, 2, "class-2 array for a class-3 probe");
    fill(0, 1'b1);
    foreach (fillers[i])
    if (shadow.owner_start[fillers[i]] + 1 == shadow.owner_start[shrinking]) below = fillers[i];
    expect_adjacent(shrinking, above, "array with a block above");
    expect_adjacent(below, shrinking, "array with a block below");
    flood_probes();
    shrink(above, "free the word above the array");
    grow(fillers[0], "class 2 must be refused");
    shrink(shrinking, "delete draws reserve class 2");
    expect_merge(shrinking, 2, "rest of the refilling block merges above");
    grow(probe2, "class 3 must be refused beside the refilled reserve");
    grow(fillers[0], "class 2 fits the merged rest");
    shrink(below, "release below a reserve block");
    expect_merge(below, 0, "no merge with the reserve");
    grow(probe2, "class 3 must be refused beside the refilled reserve");
  endtask

  task start();
    shadow = new(pool, PoolResetFree[pool]);
    env.set_cpl_backpressure(0);
    progress($sformatf("pool %0d holds %0d words for inserts", pool, shadow.limit));
  endtask

  task finish_merge();
    progress($sformatf("expected layout at the end: %s", shadow.describe()));
    finish_steps();
  endtask
endclass

// Merging allocator, directed layouts in pool 1

// Five one-word blocks at the top of a full pool, released in the order of the shape under test.
// A class-2 or class-3 array then fits only in the words the merge joined.
class fhd_alloc_merge_shapes extends fhd_alloc_merge_base;
  string shape;

  function new(string name, string shape);
    super.new(name);
    this.shape = shape;
  endfunction

  task run();
    int probe2;
    int row[5];
    if (!reduced_bench()) return;
    start();

    // Lay out the probes, then fill up to five words below the top
    build(probe2, 2, "class-2 array for a class-3 probe");
    fill(5);
    foreach (row[i]) build(row[i], 1);
    for (int i = 0; i < 4; i++) expect_adjacent(row[i], row[i+1], "five neighbours");
    flood_probes();
    progress($sformatf("blocks of VRFs %0d to %0d at the top of the pool, %s", row[0], row[4],
                       shadow.describe()));

    case (shape)
      "above": begin
        shrink(row[2], "free the block above");
        grow(fillers[0], "class 2 must be refused beside two live neighbours");
        shrink(row[1], "release below a free block");
        expect_merge(row[1], 2, "merge above");
        grow(fillers[0], "class 2 fits the merged words");
      end
      "below": begin
        shrink(row[1], "free the block below");
        shrink(row[2], "release above a free block");
        expect_merge(row[2], 1, "merge below");
        grow(fillers[0], "class 2 fits the merged words");
      end
      "both": begin
        shrink(row[1], "free the block below");
        shrink(row[3], "free the block above");
        grow(fillers[0], "class 2 must be refused with one-word blocks free");
        shrink(row[2], "release between two free blocks");
        expect_merge(row[2], 3, "merge both");
        grow(probe2, "class 3 fits the merged words");
      end
      default: begin
        shrink(row[1], "release between two live blocks");
        expect_merge(row[1], 0, "merge with neither");
        shrink(row[3], "release between two live blocks");
        expect_merge(row[3], 0, "merge with neither");
        grow(fillers[0], "class 2 must be refused with one-word blocks free");
        grow(probe2, "class 3 must be refused");
      end
    endcase
    finish_merge();
  endtask
endclass

// The pool's first word has no lower neighbour
class fhd_alloc_merge_first extends fhd_alloc_merge_base;
  function new(string name = "alloc_merge_first");
    super.new(name);
  endfunction

  task run();
    int first;
    int second;
    if (!reduced_bench()) return;
    start();
    build(first, 1, "block at the first word");
    build(second, 1, "block above it");
    premise(shadow.owner_start[first] == 0, "the first block starts at word 0");
    fill(0);
    flood_probes();

    // Release at the first word with a live block above, then with a free block above
    shrink(first, "release at the first word, live above");
    expect_merge(first, 0, "first word alone");
    grow(fillers[0], "class 2 must be refused");
    grow(first, "take the first word back");
    premise(shadow.owner_start[first] == 0, "the first word is taken back");
    shrink(second, "free the block above the first word");
    shrink(first, "release at the first word below a free block");
    expect_merge(first, 2, "first word merges above");
    grow(fillers[0], "class 2 fits the merged words");
    finish_merge();
  endtask
endclass

// A block that ends at the bump pointer lowers it, alone or with the free block below
class fhd_alloc_merge_bump extends fhd_alloc_merge_base;
  function new(string name = "alloc_merge_bump");
    super.new(name);
  endfunction

  task run();
    int probe2;
    int lower;
    int middle;
    int upper;
    int extra;
    if (!reduced_bench()) return;
    start();
    build(probe2, 2, "class-2 array that leaves a one-word block for the fill");

    // Lowered past a free block: a one-word and a two-word array take the three words
    fill(4);
    build(lower, 1);
    build(middle, 1);
    build(upper, 1);
    expect_adjacent(lower, middle, "three neighbours");
    expect_adjacent(middle, upper, "three neighbours");
    flood_probes();
    shrink(middle, "free the block below the top block");
    shrink(upper, "release at the bump pointer above a free block");
    expect_merge(upper, 5, "bump lowered with the free block below");
    build(extra, 1, "one word from the lowered region");
    premise(shadow.owner_start[extra] == shadow.owner_start[lower] + 1, "the one-word array takes the first lowered word");
    grow(fillers[2], "class 2 takes the rest of the lowered region");
    grow(fillers[3], "class 2 must be refused");

    // The two-word block at the top goes back to one word, and its release lowers the bump
    // pointer to a live block
    shrink(fillers[2], "release at the bump pointer, live block below");
    expect_merge(fillers[2], 4, "bump lowered");
    grow(fillers[3], "class 2 fits the lowered region");
    grow(fillers[4], "class 2 must be refused");
    finish_merge();
  endtask
endclass

// Neighbours released by back-to-back deletes, so that the first release runs while the other
// block waits in the deferred-free queue
class fhd_alloc_merge_deferred extends fhd_alloc_merge_base;
  bit three;

  function new(string name, bit three);
    super.new(name);
    this.three = three;
  endfunction

  // Find a run of one-word fillers, live on both sides
  function int filler_run(int length, int skip);
    int by_start[int];
    foreach (fillers[i]) by_start[shadow.owner_start[fillers[i]]] = fillers[i];
    foreach (by_start[start]) begin
      bit whole = 1'b1;
      if (start < skip) continue;
      for (int w = start; w < start + length; w++) if (!by_start.exists(w)) whole = 1'b0;
      if (whole) return start;
    end
    return -1;
  endfunction

  function int filler_at(int word);
    foreach (fillers[i]) if (shadow.owner_start[fillers[i]] == word) return fillers[i];
    return -1;
  endfunction

  // Delete back to back, in the given order, and check the unlinks overlapped the releases
  task delete_together(int vrfs[$], string what);
    int first;
    int status;
    longint gap;
    progress($sformatf("%s: deleting %0d neighbours back to back", what, vrfs.size()));
    foreach (vrfs[i]) begin
      queue_change(vrfs[i], -1, status);
      if (i == 0) first = env.last_command();
    end
    wait_commands();
    settle();
    probe_all();
    compare_all();
    gap = env.scoreboard.presented[first] - env.scoreboard.presented[first-1];
    progress($sformatf("completions %0d cycles apart, %s", gap, shadow.describe()));
    if (gap >= 64) begin
      failed_premise = 1'b1;
      check(1'b0, $sformatf(
            "premise of %s: the second delete completed %0d cycles after the first, so its block was not yet unlinked when the first release ran",
            what,
            gap
            ));
    end
  endtask

  task run();
    int probe2;
    int base;
    int vrfs[$];
    if (!reduced_bench()) return;
    start();
    build(probe2, 2, "class-2 array for a class-3 probe");
    fill(0);
    flood_probes();

    if (!three) begin
      // Lower block first, then upper block first
      base = filler_run(4, 8);
      vrfs = '{filler_at(base + 1), filler_at(base + 2)};
      delete_together(vrfs, "lower block released first");
      expect_merge(vrfs[1], 1, "second release merges below");
      grow(filler_at(base + 3), "class 2 fits the merged words");
      base = filler_run(4, base + 8);
      vrfs = '{filler_at(base + 2), filler_at(base + 1)};
      delete_together(vrfs, "upper block released first");
      expect_merge(vrfs[1], 2, "second release merges above");
      grow(probe2, "class 3 must be refused");
      grow(filler_at(base), "class 2 fits the merged words");
    end else begin
      // Lower, upper, then the middle one between two free blocks
      base = filler_run(5, 8);
      vrfs = '{filler_at(base + 1), filler_at(base + 3), filler_at(base + 2)};
      delete_together(vrfs, "three neighbours released back to back");
      expect_merge(vrfs[0], 0, "first release alone");
      expect_merge(vrfs[1], 0, "second release alone");
      expect_merge(vrfs[2], 3, "third release merges both");
      grow(probe2, "class 3 fits the merged words");
    end
    finish_merge();
  endtask
endclass

// Reserve blocks never merge, and the rest of a refilling block does
class fhd_alloc_merge_reserve extends fhd_alloc_merge_base;
  function new(string name = "alloc_merge_reserve");
    super.new(name);
  endfunction

  task run();
    if (!reduced_bench()) return;
    start();
    reserve_layout();
    finish_merge();
  endtask
endclass

// A ten-entry array in an 11-word block whose last word held the tail of a free block. The
// release above must not take that word for a free block.
class fhd_alloc_merge_stale extends fhd_alloc_merge_base;
  function new(string name = "alloc_merge_stale");
    super.new(name);
  endfunction

  task run();
    int short_array;
    int probe9;
    int run_start = -1;
    int by_start[int];
    int below;
    int above;
    int gap[$];
    if (!reduced_bench()) return;
    start();
    build(short_array, 9, "array that grows into the freed block");
    build(probe9, 9, "class-9 array for a class-11 probe");
    fill(0, 1'b1);

    // Eleven neighbouring one-word blocks, live on both sides, become one free 11-word block
    foreach (fillers[i]) by_start[shadow.owner_start[fillers[i]]] = fillers[i];
    foreach (by_start[start]) begin
      bit whole = 1'b1;
      if (run_start >= 0 || start < 8) continue;
      for (int w = start; w < start + 13; w++) if (!by_start.exists(w)) whole = 1'b0;
      if (whole) run_start = start;
    end
    premise(run_start >= 0, "thirteen neighbouring one-word blocks");
    if (run_start < 0) return;
    below = by_start[run_start];
    above = by_start[run_start+12];
    for (int w = run_start + 1; w <= run_start + 11; w++) gap.push_back(by_start[w]);
    flood_probes();
    foreach (gap[i]) shrink(gap[i]);
    progress($sformatf("eleven words merged, %s", shadow.describe()));
    premise(shadow.free_size.exists(run_start + 1) && shadow.free_size[run_start+1] == 11, "one free 11-word block");

    // The 9-to-10 insert takes the 11-word block whole and writes ten words
    grow(short_array, "ten entries in the 11-word block");
    premise(shadow.owner_start[short_array] == run_start + 1, "the array takes the free 11-word block");

    // Release above and below the short block
    shrink(above, "release above the short block");
    expect_merge(above, 0, "no merge with the short block");
    grow(probe9, "class 11 must be refused");
    shrink(below, "release below the short block");
    expect_merge(below, 0, "no merge with the short block");
    grow(probe9, "class 11 must be refused");
    shrink(short_array, "release the short block between two free words");
    expect_merge(short_array, 3, "short block merges both");
    finish_merge();
  endtask
endclass

// A release and an insert's take in one pool at every spacing up to past the release. Either
// order is correct, and both leave one free word, so the statuses do not depend on it.
class fhd_alloc_merge_race extends fhd_alloc_merge_base;
  int spacing_step = 5;
  int spacing_last = 125;
  int gaps[$];

  // Cycles from the delete's completion to the insert's, shortest and longest
  function string gap_range();
    int shortest = gaps.min()[0];
    int widest = gaps.max()[0];
    gaps.delete();
    return $sformatf("the insert completed %0d to %0d cycles after the delete", shortest, widest);
  endfunction

  function new(string name = "alloc_merge_race");
    super.new(name);
  endfunction

  // Delete one block, then after some cycles insert a one-entry array in a new VRF
  task delete_then_insert(int released, int spacing, output int taker);
    int status;
    int index;
    queue_change(released, -1, status);
    wait_commands();
    repeat (spacing) @(posedge env.sys.clk);
    taker = new_vrf();
    queue_change(taker, 1, status);
    index = env.last_command();
    wait_commands();
    gaps.push_back(int'(env.scoreboard.presented[index-1] - env.scoreboard.presented[index-2]));
    settle();
    probe_all();
    compare_all();
  endtask

  // One spacing: the race, a refused class-2 probe, then the layout put back
  task round(ref int released, input int prober, input int spacing);
    int taker;
    int second;
    delete_then_insert(released, spacing, taker);
    grow(prober);
    build(second, 1);
    shrink(taker);
    shrink(second);
    build(released, 1);
  endtask

  task run();
    int released;
    int free_word;
    int top;
    if (!reduced_bench()) return;
    start();
    void'($value$plusargs("spacing_last=%d", spacing_last));

    // The block above the released one is free and the pool is otherwise full
    fill(3);
    build(released, 1);
    build(free_word, 1);
    build(top, 1);
    shrink(free_word, "free the block above");
    flood_probes();
    progress($sformatf("free neighbour above: spacings 0 to %0d cycles", spacing_last));
    for (int s = 0; s <= spacing_last; s += spacing_step) round(released, fillers[0], s);
    progress(gap_range());

    // The released block ends at the bump pointer, with one never-used word above
    shrink(top, "lower the bump pointer past the free word");
    build(released, 1, "block that ends at the bump pointer");
    progress($sformatf("at the bump pointer: spacings 0 to %0d cycles", spacing_last));
    for (int s = 0; s <= spacing_last; s += spacing_step) round(released, fillers[0], s);
    progress(gap_range());
    finish_merge();
  endtask
endclass

// Refused inserts change no pool, and a merged block stays whole through them
class fhd_alloc_merge_refused extends fhd_alloc_merge_base;
  function new(string name = "alloc_merge_refused");
    super.new(name);
  endfunction

  task refuse(int vrf, string what);
    int earlier[PoolCount];
    int later[PoolCount];
    read_all(earlier);
    grow(vrf, what);
    read_all(later);
    for (int p = 0; p < PoolCount; p++)
      check(later[p] == earlier[p], $sformatf(
            "%s: POOL_FREE[%0d] reads %0d after the refusal, %0d before", what, p, later[p],
            earlier[p]));
  endtask

  task run();
    int probe2;
    int lower;
    int upper;
    int guard;
    int fresh;
    if (!reduced_bench()) return;
    start();
    build(probe2, 2, "class-2 array for a class-3 probe");
    fill(3);
    build(lower, 1);
    build(upper, 1);
    build(guard, 1);
    flood_probes();

    // Nothing free: a new VRF needs a root, a pool-1 word and a result word, and gets none
    fresh = new_vrf();
    refuse(fresh, "new VRF in a full pool 1");

    // Only a merged two-word block free: class 3 is refused and leaves it whole
    shrink(lower);
    shrink(upper, "two neighbours merged");
    expect_merge(upper, 1, "merge below");
    refuse(probe2, "class 3 with a two-word block free");
    grow(fillers[0], "class 2 takes the merged block whole");
    refuse(fillers[1], "class 2 in a full pool");
    finish_merge();
  endtask
endclass

// ACL and tuple-mask commands back to back

// ACL update test base: rules that share one masked key and differ only in their range
// references all land on one bucket pair, so four fill its buckets and the rest go to the stash
class fhd_update_acl_base extends fhd_update_base;
  int bucket_count;
  int stash_count;
  int stash_checks;
  bit last_placed;

  // Tags of queued inserts and the stash bit each must carry
  bit [7:0] insert_tags[$];
  bit insert_stash[$];

  function new(string name);
    super.new(name);
  endfunction

  function acl_rule base_rule(int tuple, bit v6, int rule_id, int rule_priority);
    acl_rule r = make_rule(tuple, v6, -1, -1, rule_id, rule_priority);
    if (!v6) begin
      r.src[127:32] = '0;
      r.dst[127:32] = '0;
    end
    return r;
  endfunction

  // Rule of a shared-key set with its own range references, -1 for an unused one
  static function acl_rule with_ranges(acl_rule base, int range0, int range1, int rule_id,
                                       int rule_priority);
    acl_rule r = base;
    r.range0_used = range0 >= 0;
    r.range0_index = (range0 >= 0) ? 6'(range0) : 6'(0);
    r.range1_used = range1 >= 0;
    r.range1_index = (range1 >= 0) ? 6'(range1) : 6'(0);
    r.rule_id = 14'(rule_id);
    r.rule_priority = 16'(rule_priority);
    r.action = action_of(rule_id);
    return r;
  endfunction

  // Insert into the shared bucket pair, expecting a bucket slot while one is free, then the stash
  task shared_insert(acl_rule r, bit present);
    bit [7:0] tag = env.next_tag;
    last_placed = !present && stash_count < 64;
    if (present) begin
      env.acl_insert(r, StatusExists);
      return;
    end
    if (bucket_count < 4) begin
      env.acl_insert(r, StatusOk);
      insert_tags.push_back(tag);
      insert_stash.push_back(1'b0);
      bucket_count++;
    end else if (stash_count < 64) begin
      env.acl_insert(r, StatusOk);
      insert_tags.push_back(tag);
      insert_stash.push_back(1'b1);
      stash_count++;
    end else begin
      env.acl_insert(r, StatusTableFull);
    end
  endtask

  // A delete of a bucket rule is refilled from the stash, so either kind of delete costs the
  // stash one entry while the stash holds any
  task shared_delete(acl_rule r, bit present);
    env.acl_delete(r, present ? StatusOk : StatusNotFound);
    if (!present) return;
    if (stash_count > 0) stash_count--;
    else bucket_count--;
  endtask

  // Stash bits of every insert queued since the last check, and STASH_USED
  task check_stash(string text);
    foreach (insert_tags[i]) begin
      bit [63:0] done = completion_of(insert_tags[i], OpAclInsert);
      check(done[19:16] == StatusOk && done[48] == insert_stash[i], $sformatf(
            "%s: insert with tag %02h completed %016h, expected stash bit %0b",
            text,
            insert_tags[i],
            done,
            insert_stash[i]
            ));
      stash_checks++;
    end
    insert_tags.delete();
    insert_stash.delete();
    completions.delete();
    env.expect_register(RegStashUsed, stash_count, $sformatf("STASH_USED %s", text));
  endtask

  // Key that hits a rule of a shared-key set through a source-port range checker
  function key_item port_key(acl_rule base, int sport, int dport = -1);
    key_item k = rule_key(base);
    k.src = fhd_key_gen::random_addr();
    k.sport = 16'(sport);
    if (dport >= 0) k.dport = 16'(dport);
    return k;
  endfunction
endclass

// ACL insert and delete of the same rule with no gap, and of rules that share one bucket pair, so
// that a delete and the insert behind it meet on one row and on the stash in consecutive update
// cycles. Includes deletes that refill a bucket from the stash right before an insert that must
// then spill, and an IPv6 rule in a tuple pair.
class fhd_test_update_acl_same_rule extends fhd_update_acl_base;
  acl_rule shared[8];
  bit shared_present[8];
  acl_rule wide;
  bit wide_present;
  int rounds = 2;
  localparam int RangeBase = 4000;

  function new(string name = "update_acl_same_rule");
    super.new(name);
  endfunction

  task insert(int index);
    shared_insert(shared[index], shared_present[index]);
    shared_present[index] |= last_placed;
  endtask

  task remove(int index);
    shared_delete(shared[index], shared_present[index]);
    shared_present[index] = 1'b0;
  endtask

  task wide_insert();
    env.acl_insert(wide, wide_present ? StatusExists : StatusOk);
    wide_present = 1'b1;
  endtask

  task wide_delete();
    env.acl_delete(wide, wide_present ? StatusOk : StatusNotFound);
    wide_present = 1'b0;
  endtask

  // Winner of a key with source port RangeBase + j, as the specification gives it: rule j + 1
  // through its checker, else the rule without references, which has the lowest priority
  task expect_winners();
    for (int j = 0; j < 8; j++) begin
      int winner = -1;
      if (j < 7 && shared_present[j+1]) winner = j + 1;
      else if (shared_present[0]) winner = 0;
      expect_acl(port_key(shared[0], RangeBase + j), winner >= 0,
                 (winner >= 0) ? shared[winner].rule_id : 0,
                 (winner >= 0) ? shared[winner].action : 0);
    end
    expect_acl(rule_key(wide), wide_present, wide_present ? wide.rule_id : 0,
               wide_present ? wide.action : 0);
  endtask

  task run_phase(int round, int phase, key_item keys[$]);
    flood(keys);
    env.cycles(50);
    if (phase == 1) held_batch_start();
    if (phase == 2) env.set_cpl_backpressure(60);

    // One rule in and out, then the bucket pair filled and spilled
    insert(0);
    remove(0);
    insert(0);
    remove(0);
    remove(0);
    insert(0);
    insert(0);
    for (int i = 1; i < 6; i++) insert(i);
    remove(2);
    insert(6);
    remove(6);
    insert(6);
    remove(6);
    insert(6);
    insert(7);
    remove(7);
    remove(7);
    insert(7);
    insert(7);
    wide_insert();
    wide_delete();
    wide_insert();
    wide_delete();
    wide_delete();
    wide_insert();
    if (phase == 1) held_batch_end(30);
    wait_commands();
    drain_results();
    quiet_point($sformatf("round %0d, phase %0d: bucket pair full, %0d in the stash", round, phase,
                          stash_count));
    check_stash($sformatf("round %0d, phase %0d, after the fill", round, phase));
    expect_winners();
    step("winners looked up");

    // Every rule out again, back to back
    flood(keys);
    if (phase == 1) held_batch_start();
    for (int i = 0; i < 8; i++) remove(i);
    wide_delete();
    if (phase == 1) held_batch_end(30);
    wait_commands();
    env.set_cpl_backpressure(0);
    drain_results();
    quiet_point($sformatf("round %0d, phase %0d: every rule deleted", round, phase));
    check(bucket_count == 0 && stash_count == 0, "rule counts of the test out of step");
    check_stash($sformatf("round %0d, phase %0d, after the deletes", round, phase));
    expect_winners();
    step("misses looked up");
  endtask

  task run();
    acl_mask m4 = no_mask();
    acl_mask m6 = no_mask();
    acl_rule base;
    key_item keys[$];
    void'($value$plusargs("rounds=%d", rounds));
    start_watchdog();
    watch();

    // Tuple 0 on protocol and destination port, tuple 2 IPv6 on protocol and destination /64
    m4.proto = '1;
    m4.dport = '1;
    m6.proto = '1;
    m6.dst = fhd_model::prefix_mask(1'b1, 64);
    env.tuple_mask(0, 1'b1, 1'b0, m4, StatusOk);
    env.tuple_mask(2, 1'b1, 1'b1, m6, StatusOk);
    // Eight rules on one key: one without references, the others each on a checker of its own
    // source port, and the last also on a checker that every key of the tuple hits
    base = base_rule(0, 1'b0, 800, 1);
    for (int i = 0; i < 7; i++) env.range_write(i, 1'b0, RangeBase + i, RangeBase + i, StatusOk);
    env.range_write(7, 1'b1, base.dport, base.dport, StatusOk);
    for (int i = 0; i < 8; i++)
      shared[i] = with_ranges(base, (i == 0) ? -1 : i - 1, (i == 7) ? 7 : -1, 800 + i, 10 + i);
    shared[0].rule_priority = 1;
    wide = base_rule(2, 1'b1, 820, 5);
    wide.proto = base.proto ^ 8'h01;
    wait_commands();
    progress($sformatf("tuple 0 bucket pair: way 0 row %0d, way 1 row %0d",
                       fhd_cuckoo_base::rule_row(shared[0], m4, 0),
                       fhd_cuckoo_base::rule_row(shared[0], m4, 1)));

    for (int j = 0; j < 8; j++) begin
      keys.push_back(port_key(base, RangeBase + j));
      keys.push_back(port_key(base, RangeBase + j));
    end
    keys.push_back(port_key(base, RangeBase + 100));
    keys.push_back(rule_key(wide));
    keys.push_back(rule_key(wide));
    for (int round = 0; round < rounds; round++)
    for (int phase = 0; phase < 3; phase++) run_phase(round, phase, keys);
    progress($sformatf("%0d stash bits checked", stash_checks));
  endtask
endclass

// ACL inserts that make a chain of cuckoo moves while the stash holds 63 and then 64 rules, at
// full lookup load. The stash is filled through one bucket pair of tuple 0, and the chains are
// built in tuple 4 from the published hash, as in the insert order of the specification. The
// 64th stash rule, a refused insert, a chain insert with the stash full, and a refill followed at
// once by a spill all run back to back.
class fhd_test_update_acl_moves_stash extends fhd_update_acl_base;
  acl_rule shared[$];
  bit shared_present[$];
  acl_rule chain_rules[$];
  bit used_rows[2][int];
  acl_mask chain_mask;
  int next_id = 3000;
  localparam int RangeBase = 6000;

  function new(string name = "update_acl_moves_stash");
    super.new(name);
  endfunction

  function int fresh_row(int way);
    int row;
    do row = $urandom_range(319); while (used_rows[way].exists(row));
    used_rows[way][row] = 1'b1;
    return row;
  endfunction

  function acl_rule chain_rule(acl_rule base, fhd_h3_ref::vector_t key);
    acl_rule r = fhd_cuckoo_base::rule_from(base, key);
    r.rule_id = 14'(next_id);
    r.action = action_of(next_id);
    r.rule_priority = 16'($urandom_range(7));
    next_id++;
    return r;
  endfunction

  // Buckets X0 to XN of tuple 4, where the rules of XK can only move on to XK + 1 and only XN has
  // a free slot. Each pair of rows shares one row with the pair before it, in alternate ways. The
  // fill is queued back to back and must make no move, and the returned rule sits on X0 and X1,
  // so its insert must make exactly the given number of moves.
  task build_chain(int moves, output acl_rule mover, output bit built);
    fhd_h3_ref::vector_q_t pairs[$];
    fhd_h3_ref::vector_q_t found;
    fhd_h3_ref::vector_t free = '0;
    fhd_h3_ref::vector_t current;
    acl_rule base;
    int pairs_needed = moves + 1;
    built = 1'b0;
    free[205:174] = '1;
    free[77:46] = '1;
    free[37:6] = '1;

    // Start on rows that no chain uses yet
    do begin
      base = base_rule(4, 1'b0, 0, 0);
      current = fhd_cuckoo_base::rule_input(base, chain_mask);
    end while (used_rows[0].exists(fhd_cuckoo_base::input_row(1'b0, 0, current)) ||
               used_rows[1].exists(fhd_cuckoo_base::input_row(1'b0, 1, current)));
    used_rows[0][fhd_cuckoo_base::input_row(1'b0, 0, current)] = 1'b1;
    used_rows[1][fhd_cuckoo_base::input_row(1'b0, 1, current)] = 1'b1;

    // Key pairs from the published hash
    found = fhd_cuckoo_base::steer(1'b0, 0, current, free, fhd_cuckoo_base::input_row(
                                   1'b0, 1, current), -1, 3);
    pairs.push_back(found);
    if (found.size() > 0) current = found[0];
    for (int k = 1; k < pairs_needed; k++) begin
      int keep = k % 2;
      found = fhd_cuckoo_base::steer(1'b0, keep, current, free, fresh_row(1 - keep), -1,
                                     (k == pairs_needed - 1) ? 4 : 2);
      pairs.push_back(found);
      if (found.size() > 0) current = found[0];
    end
    check(pairs[0].size() == 3 && pairs[$].size() == 4, "hash reference: no chain of buckets found");
    foreach (pairs[k]) if (pairs[k].size() < 2) return;
    if (pairs[0].size() < 3 || pairs[$].size() < 4) return;

    // Fill the last pair and free one slot of XN, then fill back to X0
    for (int n = 0; n < 4; n++) begin
      chain_rules.push_back(chain_rule(base, pairs[$][n]));
      env.acl_insert(chain_rules[$], StatusOk);
    end
    begin
      int freed = chain_rules.size() - 4 + ((pairs_needed % 2 == 0) ? 0 : 1);
      env.acl_delete(chain_rules[freed], StatusOk);
      chain_rules.delete(freed);
    end
    for (int k = pairs_needed - 2; k >= 0; k--)
    for (int n = 0; n < 2; n++) begin
      chain_rules.push_back(chain_rule(base, pairs[k][n]));
      env.acl_insert(chain_rules[$], StatusOk);
    end
    mover = chain_rule(base, pairs[0][2]);
    built = 1'b1;
  endtask

  // Every completion of the batch: no chain fill may move or spill, and the mover makes exactly
  // the given number of moves without the stash
  task check_chain(bit [7:0] mover_tag, int moves, string text);
    bit [63:0] done = completion_of(mover_tag, OpAclInsert);
    int fill_moves = 0;
    foreach (completions[i])
      if (completions[i][7:0] == OpAclInsert && completions[i][15:8] != mover_tag &&
          !completions[i][48])
        fill_moves += int'(completions[i][54:49]);
    check(done[19:16] == StatusOk && !done[48] && int'(done[54:49]) == moves && fill_moves == 0,
          $sformatf(
          "%s: chain insert completed %016h, expected OK with %0d moves and no stash bit, %0d moves while filling",
          text,
          done,
          moves,
          fill_moves
          ));
    progress($sformatf("%s: the insert made %0d cuckoo moves", text, int'(done[54:49])));
  endtask

  task insert_shared(int index);
    shared_insert(shared[index], shared_present[index]);
    shared_present[index] |= last_placed;
  endtask

  task delete_shared(int index);
    shared_delete(shared[index], shared_present[index]);
    shared_present[index] = 1'b0;
  endtask

  task run();
    acl_mask m4 = no_mask();
    acl_rule base;
    acl_rule mover;
    key_item keys[$];
    bit built;
    bit [7:0] mover_tag;
    start_watchdog();
    watch();
    chain_mask = fhd_cuckoo_base::full_mask(1'b0);

    // Tuple 0 shares one key over 70 rules, told apart by checkers on the source port
    m4.proto = '1;
    m4.dport = '1;
    env.tuple_mask(0, 1'b1, 1'b0, m4, StatusOk);
    env.tuple_mask(4, 1'b1, 1'b0, chain_mask, StatusOk);
    for (int i = 0; i < RangeCount; i++)
      env.range_write(i, 1'b0, RangeBase + i, RangeBase + i, StatusOk);
    base = base_rule(0, 1'b0, 0, 0);
    for (int k = 0; k < 70; k++) begin
      shared.push_back(with_ranges(base, k % 64, (k >= 64) ? 1 : -1, 2000 + k, 100 + k));
      shared_present.push_back(1'b0);
    end
    wait_commands();
    for (int i = 0; i < RangeCount; i++) keys.push_back(port_key(base, RangeBase + i));

    // Four bucket rules and 63 stash rules at full lookup load
    flood(keys);
    env.cycles(50);
    for (int k = 0; k < 67; k++) insert_shared(k);
    wait_commands();
    drain_results();
    quiet_point("67 rules on one bucket pair of tuple 0");
    check_stash("with 63 rules in the stash");

    // A chain of four moves with 63 rules in the stash
    build_chain(4, mover, built);
    if (!built) return;
    foreach (chain_rules[i]) keys.push_back(rule_key(chain_rules[i]));
    keys.push_back(rule_key(mover));
    keys.push_back(rule_key(mover));
    flood(keys);
    wait_commands();
    mover_tag = env.next_tag;
    env.acl_insert(mover, StatusOk);
    chain_rules.push_back(mover);
    wait_commands();
    check_chain(mover_tag, 4, "stash at 63");

    // The 64th stash rule and a refused one, back to back
    insert_shared(67);
    insert_shared(68);
    wait_commands();
    drain_results();
    quiet_point("stash full");
    check_stash("with the stash full");

    // A chain of three moves with the stash full
    build_chain(3, mover, built);
    if (!built) return;
    foreach (chain_rules[i]) keys.push_back(rule_key(chain_rules[i]));
    keys.push_back(rule_key(mover));
    keys.push_back(rule_key(mover));
    flood(keys);
    wait_commands();
    mover_tag = env.next_tag;
    env.acl_insert(mover, StatusOk);
    chain_rules.push_back(mover);
    wait_commands();
    check_chain(mover_tag, 3, "stash full");
    env.expect_register(RegStashUsed, 64, "STASH_USED after a chain insert with the stash full");

    // A bucket delete refills the stash slot that the insert behind it must take, then a refusal
    completions.delete();
    delete_shared(0);
    insert_shared(68);
    insert_shared(69);
    delete_shared(67);
    insert_shared(69);
    wait_commands();
    drain_results();
    quiet_point("refill and spill back to back");
    check_stash("after the refill and spill");
    foreach (chain_rules[i])
      expect_acl(rule_key(chain_rules[i]), 1'b1, chain_rules[i].rule_id, chain_rules[i].action);
    step("every chain rule looked up");

    // Everything out, back to back, under load
    flood(keys);
    foreach (shared[k]) delete_shared(k);
    foreach (chain_rules[i]) env.acl_delete(chain_rules[i], StatusOk);
    wait_commands();
    drain_results();
    quiet_point("every rule deleted");
    check_stash("with every rule deleted");
    env.expect_register(RegAclRules, 0, "ACL_RULES");
    step("done");
  endtask
endclass

// TUPLE_MASK right behind ACL commands on its tuple and the reverse, with no gap, so that the
// rule count of a tuple and the mask that an insert hashes with are read in the cycles right after
// the command before them changed them. Covers an IPv6 tuple and its claimed partner, a rule that
// sits in the stash, and a range checker written right after a rule that uses it.
class fhd_test_update_tuple_after_insert extends fhd_update_acl_base;
  acl_rule left[$];
  localparam int RangeBase = 7000;

  function new(string name = "update_tuple_after_insert");
    super.new(name);
  endfunction

  static function acl_mask v4_mask(int variant);
    acl_mask m = '{default: 0};
    m.proto = '1;
    m.dst   = {96'h0, (variant == 0) ? 32'hffff_ff00 : 32'hffff_0000};
    m.dport = (variant == 0) ? 16'hffff : 16'h0;
    m.vrf   = (variant == 0) ? 10'h0 : '1;
    return m;
  endfunction

  static function acl_mask v6_mask();
    acl_mask m = '{default: 0};
    m.proto = '1;
    m.dst   = fhd_model::prefix_mask(1'b1, 64);
    m.src   = fhd_model::prefix_mask(1'b1, 48);
    return m;
  endfunction

  task run_batch(int index, key_item keys[$]);
    flood(keys);
    env.cycles(50);
  endtask

  task finish_batch(string text);
    wait_commands();
    drain_results();
    quiet_point(text);
  endtask

  task run();
    acl_mask zero = no_mask();
    acl_mask shared_mask = no_mask();
    acl_rule r1;
    acl_rule v6_rule;
    acl_rule partner_rule;
    acl_rule ranged;
    acl_rule shared[5];
    key_item keys[$];
    start_watchdog();
    watch();
    r1 = base_rule(1, 1'b0, 900, 9);
    r1.proto = 8'd61;
    v6_rule = base_rule(4, 1'b1, 901, 9);
    v6_rule.proto = 8'd62;
    partner_rule = base_rule(5, 1'b0, 902, 9);
    partner_rule.proto = 8'd63;
    ranged = base_rule(6, 1'b0, 903, 9);
    ranged.proto = 8'd64;
    ranged.range0_used = 1'b1;
    ranged.range0_index = 6'd9;
    shared_mask.proto = '1;
    for (int i = 0; i < 5; i++) begin
      shared[i] = with_ranges(base_rule(3, 1'b0, 0, 0), i, -1, 910 + i, 20 + i);
      shared[i].proto = 8'd65;
      env.range_write(i, 1'b1, RangeBase + i, RangeBase + i, StatusOk);
    end
    env.range_write(9, 1'b0, 0, 0, StatusOk);
    wait_commands();

    keys = '{rule_key(r1), rule_key(r1), rule_key(v6_rule), rule_key(v6_rule)};
    keys.push_back(rule_key(partner_rule));
    keys.push_back(rule_key(ranged));
    keys.push_back(port_key(ranged, RangeBase + 99));
    keys.push_back(port_key(ranged, 0));
    for (int i = 0; i < 5; i++) keys.push_back(port_key(shared[i], 0, RangeBase + i));

    // Tuple 1: configure, insert, mask refused, delete, new mask, insert under it, remove
    run_batch(0, keys);
    env.tuple_mask(1, 1'b1, 1'b0, v4_mask(0), StatusOk);
    env.acl_insert(r1, StatusOk);
    env.tuple_mask(1, 1'b1, 1'b0, v4_mask(1), StatusTupleBusy);
    env.tuple_mask(1, 1'b0, 1'b0, zero, StatusTupleBusy);
    env.acl_delete(r1, StatusOk);
    env.tuple_mask(1, 1'b1, 1'b0, v4_mask(1), StatusOk);
    env.acl_insert(r1, StatusOk);
    env.acl_insert(r1, StatusExists);
    env.acl_delete(r1, StatusOk);
    env.tuple_mask(1, 1'b0, 1'b0, zero, StatusOk);
    env.acl_insert(r1, StatusBadTuple);
    env.acl_delete(r1, StatusBadTuple);
    env.tuple_mask(1, 1'b1, 1'b0, v4_mask(0), StatusOk);
    env.acl_insert(r1, StatusOk);
    finish_batch("tuple 1 masks around its rule");

    // Tuples 4 and 5: the IPv6 claim and its release, each command right behind the last
    run_batch(1, keys);
    env.tuple_mask(4, 1'b1, 1'b1, v6_mask(), StatusOk);
    env.acl_insert(partner_rule, StatusBadTuple);
    env.tuple_mask(5, 1'b1, 1'b0, v4_mask(0), StatusBadTuple);
    env.acl_insert(v6_rule, StatusOk);
    env.tuple_mask(4, 1'b0, 1'b0, zero, StatusTupleBusy);
    env.acl_delete(v6_rule, StatusOk);
    env.tuple_mask(4, 1'b0, 1'b0, zero, StatusOk);
    env.tuple_mask(5, 1'b1, 1'b0, v4_mask(0), StatusOk);
    env.acl_insert(partner_rule, StatusOk);
    env.tuple_mask(4, 1'b1, 1'b1, v6_mask(), StatusTupleBusy);
    env.acl_delete(partner_rule, StatusOk);
    env.tuple_mask(4, 1'b1, 1'b1, v6_mask(), StatusTupleBusy);
    env.tuple_mask(5, 1'b0, 1'b0, zero, StatusOk);
    env.tuple_mask(4, 1'b1, 1'b1, v6_mask(), StatusOk);
    env.acl_insert(v6_rule, StatusOk);
    finish_batch("IPv6 tuple 4 claims and releases tuple 5");

    // Tuple 3: four bucket rules and one in the stash, masks refused until the last one leaves
    run_batch(2, keys);
    env.tuple_mask(3, 1'b1, 1'b0, shared_mask, StatusOk);
    for (int i = 0; i < 5; i++) shared_insert(shared[i], 1'b0);
    env.tuple_mask(3, 1'b1, 1'b0, v4_mask(0), StatusTupleBusy);
    shared_delete(shared[4], 1'b1);
    env.tuple_mask(3, 1'b0, 1'b0, zero, StatusTupleBusy);
    for (int i = 0; i < 4; i++) shared_delete(shared[i], 1'b1);
    env.tuple_mask(3, 1'b1, 1'b0, v4_mask(0), StatusOk);
    env.tuple_mask(3, 1'b1, 1'b0, shared_mask, StatusOk);
    for (int i = 0; i < 5; i++) shared_insert(shared[i], 1'b0);
    shared_delete(shared[0], 1'b1);
    env.tuple_mask(3, 1'b1, 1'b0, shared_mask, StatusTupleBusy);
    finish_batch("tuple 3 with a rule in the stash");
    check_stash("tuple 3");

    // Tuple 6: a checker written right behind the insert of a rule that uses it
    run_batch(3, keys);
    env.tuple_mask(6, 1'b1, 1'b0, v4_mask(0), StatusOk);
    env.acl_insert(ranged, StatusOk);
    env.range_write(9, 1'b0, RangeBase + 99, RangeBase + 99, StatusOk);
    env.acl_delete(ranged, StatusOk);
    env.range_write(9, 1'b0, 0, 0, StatusOk);
    env.acl_insert(ranged, StatusOk);
    env.range_write(9, 1'b0, RangeBase + 99, RangeBase + 99, StatusOk);
    finish_batch("tuple 6 rule and its checker");

    // Rules left in place, each on its own protocol
    expect_acl(rule_key(r1), 1'b1, r1.rule_id, r1.action);
    expect_acl(rule_key(v6_rule), 1'b1, v6_rule.rule_id, v6_rule.action);
    expect_acl(rule_key(partner_rule), 1'b0, 0, 0);
    expect_acl(port_key(ranged, RangeBase + 99), 1'b1, ranged.rule_id, ranged.action);
    expect_acl(port_key(ranged, 0), 1'b0, 0, 0);
    for (int i = 0; i < 5; i++)
      expect_acl(port_key(shared[i], 0, RangeBase + i), i > 0, (i > 0) ? shared[i].rule_id : 0,
                 (i > 0) ? shared[i].action : 0);
    step("done");
  endtask
endclass

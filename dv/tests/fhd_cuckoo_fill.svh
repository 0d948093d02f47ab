// ACL occupancy and findability under moves

class fhd_test_acl_occupancy extends fhd_cuckoo_base;
  int probe_count = 1500;

  function new(string name = "acl_occupancy");
    super.new(name);
  endfunction

  // Vary the source prefix per tuple
  static function acl_mask tuple_mask_of(int t, bit v6);
    acl_mask m = full_mask(v6);
    m.src = fhd_model::prefix_mask(v6, v6 ? 64 + 8 * t : 16 + 2 * t);
    return m;
  endfunction

  // Fill round robin up to the first spill
  task fill(bit v6, int tuples[$], int places, output real figure);
    int per_tuple[TupleCount];
    int sent_tuples[$];
    int inserts_seen;
    int sent;
    int in_buckets;
    int spill_tuple = -1;
    int stash_used;
    int acl_rules;
    int limit = places + 200;
    longint started = env.sys.cycle;
    int moves_before = env.scoreboard.moves_total;
    acl_rule live[$];

    // Configure the tuples
    foreach (tuples[i]) env.tuple_mask(tuples[i], 1'b1, v6, tuple_mask_of(tuples[i], v6), StatusOk);
    settle();
    completions.delete();
    progress($sformatf(
             "%s: %0d tuples, %0d rule places, inserting until the first stash spill",
             v6 ? "IPv6" : "IPv4",
             tuples.size(),
             places
             ));

    // Insert until the stash bit
    while (env.scoreboard.rules_at_first_spill < 0 && sent < limit) begin
      int t = tuples[sent%tuples.size()];
      acl_rule r = random_rule(t, v6);
      throttle();
      sent_tuples.push_back(t);
      env.acl_insert(r);
      sent++;
      if (sent % 1000 == 0)
        progress($sformatf(
                 "%0d inserts, %0d rules, %0.1f%% of places, %0d moves so far",
                 sent,
                 env.model.acl_rules,
                 100.0 * env.model.acl_rules / places,
                 env.scoreboard.moves_total - moves_before
                 ));
    end
    settle();

    // Count bucket rules before the spill
    in_buckets = 0;
    foreach (completions[i]) begin
      int t;
      if (completions[i][7:0] != OpAclInsert) continue;
      t = sent_tuples[inserts_seen++];
      if (completions[i][19:16] != StatusOk) continue;
      if (completions[i][48]) begin
        spill_tuple = t;
        break;
      end
      in_buckets++;
      per_tuple[t]++;
    end
    check(spill_tuple >= 0, $sformatf("no stash spill after %0d inserts", sent));
    check(in_buckets == env.scoreboard.rules_at_first_spill, $sformatf(
          "%0d rules before the spill by completions, %0d by the scoreboard",
          in_buckets,
          env.scoreboard.rules_at_first_spill
          ));
    figure = 100.0 * in_buckets / places;
    foreach (tuples[i])
      progress($sformatf(
               "tuple %0d: %0d rules, %0.1f%% of its places",
               tuples[i],
               per_tuple[tuples[i]],
               100.0 * per_tuple[tuples[i]] * tuples.size() / places
               ));
    progress($sformatf(
             "%s first spill in tuple %0d after %0d rules: %0.2f%% of %0d places, %0d cycles",
             v6 ? "IPv6" : "IPv4",
             spill_tuple,
             in_buckets,
             figure,
             places,
             env.sys.cycle - started
             ));
    progress($sformatf(
             "cuckoo moves %0d in all, at most %0d in one insert",
             env.scoreboard.moves_total - moves_before,
             env.scoreboard.moves_max
             ));
    check(figure >= 85.0, $sformatf(
          "%s occupancy at the first spill is %0.2f%%, under 85%%", v6 ? "IPv6" : "IPv4", figure));

    // Compare stash and counters
    read_register(RegStashUsed, stash_used);
    read_register(RegAclRules, acl_rules);
    check(
        stash_used == env.scoreboard.stash_used && stash_used >= 1, $sformatf(
        "STASH_USED reads %0d, %0d inserts went to the stash", stash_used, env.scoreboard.stash_used
        ));
    check(acl_rules == env.model.acl_rules, $sformatf(
          "ACL_RULES reads %0d, model holds %0d", acl_rules, env.model.acl_rules));
    env.check_counters();

    // Look up a sample of rules
    env.model.live_rules(live);
    live.shuffle();
    for (int i = 0; i < probe_count && i < live.size(); i++) probe_rule(live[i]);
    step($sformatf(
         "%0d stored rules looked up", (live.size() < probe_count) ? live.size() : probe_count));
  endtask

  task run();
    real figure_v4;
    real figure_v6;
    void'($value$plusargs("probes=%d", probe_count));
    watch();
    fill(1'b0, '{0, 1, 2, 3, 4, 5, 6, 7}, 8 * 1280, figure_v4);

    // Reset for the IPv6 figure
    env.reset_dut(16);
    next_id = 0;
    fill(1'b1, '{0, 2, 4, 6}, 4 * 1280, figure_v6);
    progress($sformatf(
             "occupancy at the first spill: IPv4 %0.2f%% of 10240, IPv6 %0.2f%% of 5120",
             figure_v4,
             figure_v6
             ));
  endtask
endclass

class fhd_test_cuckoo_findable extends fhd_cuckoo_base;
  placed_rule placed[$];
  int prefill = 1000;
  int inserts = 300;

  function new(string name = "cuckoo_findable");
    super.new(name);
  endfunction

  // Collect rules one and two moves away
  function void hot_rules(placed_rule incoming, ref acl_rule hot[$]);
    int rows0[$];
    int rows1[$];
    hot.delete();
    rows0.push_back(incoming.row0);
    rows1.push_back(incoming.row1);
    foreach (placed[i]) begin
      if (placed[i].rule.tuple != incoming.rule.tuple) continue;
      if (placed[i].row0 == incoming.row0) rows1.push_back(placed[i].row1);
      if (placed[i].row1 == incoming.row1) rows0.push_back(placed[i].row0);
    end
    foreach (placed[i]) begin
      if (placed[i].rule.tuple != incoming.rule.tuple) continue;
      if (placed[i].row0 inside {rows0} || placed[i].row1 inside {rows1})
        hot.push_back(placed[i].rule);
    end
  endfunction

  task run();
    acl_mask masks[2];
    int tuples[2] = '{0, 2};
    fhd_cuckoo_key_gen generator = new(env.model, 7);
    int moved_inserts;
    int hot_total;
    int spills;
    int moves_before;
    void'($value$plusargs("prefill=%d", prefill));
    void'($value$plusargs("inserts=%d", inserts));
    watch();

    // Configure IPv4 tuple 0 and IPv6 tuple 2
    masks[0] = full_mask(1'b0);
    masks[1] = full_mask(1'b1);
    masks[1].src = fhd_model::prefix_mask(1'b1, 96);
    env.tuple_mask(0, 1'b1, 1'b0, masks[0], StatusOk);
    env.tuple_mask(2, 1'b1, 1'b1, masks[1], StatusOk);
    settle();

    // Prefill without traffic
    progress($sformatf("prefill %0d rules per tuple", prefill));
    for (int i = 0; i < 2 * prefill; i++) begin
      acl_rule r = random_rule(tuples[i%2], i % 2 == 1);
      throttle();
      env.acl_insert(r, StatusOk);
      placed.push_back(place(r, masks[i%2]));
    end
    settle();
    progress(
        $sformatf(
        "%0d rules, %0d moves during the prefill", env.model.acl_rules, env.scoreboard.moves_total
        ));

    // Insert one at a time under aimed lookups
    moves_before = env.scoreboard.moves_total;
    env.start_traffic(0, generator);
    for (int i = 0; i < inserts; i++) begin
      acl_rule r = random_rule(tuples[i%2], i % 2 == 1);
      placed_rule p = place(r, masks[i%2]);
      bit [63:0] done;
      bit [7:0] tag = env.next_tag;
      hot_rules(p, generator.hot);
      hot_total += generator.hot.size();
      env.acl_insert(r);
      throttle(1);
      env.cycles(1);
      done = completion_of(tag, OpAclInsert);
      if (done[19:16] == StatusOk) placed.push_back(p);
      if (done[54:49] != 0) moved_inserts++;
      if (done[48]) spills++;
      if ((i + 1) % 50 == 0)
        progress($sformatf(
                 "%0d inserts under traffic, %0d with moves, %0d moves, %0d to the stash, %0d results checked",
                 i + 1,
                 moved_inserts,
                 env.scoreboard.moves_total - moves_before,
                 spills,
                 env.scoreboard.results_checked
                 ));
    end

    // Look up stored rules while idle
    generator.hot.delete();
    foreach (placed[i]) generator.hot.push_back(placed[i].rule);
    generator.hot_weight = 100;
    env.cycles(3000);
    env.stop_traffic();
    settle();
    progress($sformatf(
             "%0d rules, %0d inserts moved rules (%0d moves, at most %0d), %0d aimed keys, %0d rules in the hot set on average",
             env.model.acl_rules,
             moved_inserts,
             env.scoreboard.moves_total - moves_before,
             env.scoreboard.moves_max,
             generator.hot_draws,
             hot_total / inserts
             ));
    check(moved_inserts >= inserts / 10, $sformatf(
          "only %0d of %0d inserts made moves", moved_inserts, inserts));
    env.check_counters();
  endtask
endclass

// ACL fill test

class fhd_test_acl_fill extends fhd_test_base;
  int full_target = 8;
  int insert_limit = 2000;
  int inserted;
  int tuple;
  bit v6;

  function new(string name = "acl_fill");
    super.new(name);
  endfunction

  function acl_rule random_rule();
    acl_rule r = '{default: 0};
    r.tuple = tuple;
    r.v6 = v6;
    r.vrf = 10'(3 + $urandom_range(1));
    r.src = fhd_key_gen::random_addr();
    r.dst = fhd_key_gen::random_addr();
    r.proto = 8'(6 + 11 * $urandom_range(1));
    r.sport = fhd_key_gen::random_port();
    r.dport = fhd_key_gen::random_port();
    r.range0_used = $urandom_range(3) == 0;
    r.range0_index = 6'($urandom());
    r.rule_id = 14'(inserted);
    r.rule_priority = 16'($urandom_range(7));
    r.action = 8'($urandom());
    return r;
  endfunction

  task throttle();
    while (env.scoreboard.commands.size() - env.scoreboard.completed >= 4) env.cycles(1);
  endtask

  // Insert until the count of TABLE_FULL completions reaches a target
  task fill(int target);
    while (env.scoreboard.status_counts[StatusTableFull] < target && inserted < insert_limit) begin
      throttle();
      env.acl_insert(random_rule());
      inserted++;
      if (inserted % 200 == 0)
        progress($sformatf(
                 "%0d inserts, %0d rules, %0d went to the stash, %0d TABLE_FULL",
                 inserted,
                 env.model.acl_rules,
                 env.scoreboard.stash_used,
                 env.scoreboard.status_counts[StatusTableFull]
                 ));
    end
  endtask

  task run();
    acl_mask m = '{default: 0};
    int slots = 2 * 320 * 2;
    acl_rule live[$];
    void'($value$plusargs("full_target=%d", full_target));
    void'($value$plusargs("insert_limit=%d", insert_limit));
    tuple = 2 * $urandom_range(3);
    v6 = 1'($urandom_range(1));

    // One tuple, keys differ in addresses and ports
    m.vrf = '1;
    m.proto = '1;
    m.sport = '1;
    m.dport = '1;
    m.src = fhd_model::prefix_mask(v6, v6 ? 64 : 24);
    m.dst = fhd_model::prefix_mask(v6, v6 ? 64 : 32);
    env.tuple_mask(tuple, 1'b1, v6, m, StatusOk);
    for (int i = 0; i < RangeCount; i++) begin
      int low = $urandom_range(60000);
      env.range_write(i, 1'(i % 2), low, low + $urandom_range(5000));
    end
    env.wait_quiet();
    progress($sformatf("tuple %0d %s, %0d slots", tuple, v6 ? "IPv6" : "IPv4", slots));

    // Fill under traffic that looks for the stored rules
    env.key_generator.route_weight = 0;
    env.key_generator.host_weight = 0;
    env.key_generator.rule_weight = 85;
    env.key_generator.vrfs = '{3, 4};
    env.set_cpl_backpressure(20);
    env.start_traffic();
    fill(full_target);
    env.stop_traffic();
    env.wait_quiet();

    // Occupancy at the first spill
    progress($sformatf(
             "%0d rules stored, %0d went to the stash, %0d TABLE_FULL",
             env.model.acl_rules,
             env.scoreboard.stash_used,
             env.scoreboard.status_counts[StatusTableFull]
             ));
    if (env.scoreboard.rules_at_first_spill >= 0)
      progress($sformatf(
               "first stash spill at %0d rules, %0.1f%% slot occupancy",
               env.scoreboard.rules_at_first_spill,
               100.0 * env.scoreboard.rules_at_first_spill / slots
               ));
    progress($sformatf(
             "cuckoo moves: %0d in all, at most %0d in one insert",
             env.scoreboard.moves_total,
             env.scoreboard.moves_max
             ));
    env.scoreboard.check(env.scoreboard.status_counts[StatusTableFull] >= full_target, $sformatf(
                         "no TABLE_FULL after %0d inserts", inserted));
    env.check_counters();

    // Delete a third of the rules under traffic, so the stash drains back into buckets
    env.start_traffic();
    env.model.live_rules(live);
    live.shuffle();
    for (int i = 0; i < live.size() / 3; i++) begin
      throttle();
      env.acl_delete(live[i], StatusOk);
    end
    env.wait_quiet();
    progress($sformatf("%0d rules after deleting a third", env.model.acl_rules));

    // Refill to the next TABLE_FULL
    insert_limit = inserted + 2000;
    fill(env.scoreboard.status_counts[StatusTableFull] + 1);
    env.stop_traffic();
    env.wait_quiet();
    progress($sformatf("refilled to %0d rules", env.model.acl_rules));
    env.check_counters();

    // Every stored rule is still found with no update running
    env.start_traffic();
    env.cycles(6000);
    env.stop_traffic();
    env.wait_quiet();
  endtask
endclass

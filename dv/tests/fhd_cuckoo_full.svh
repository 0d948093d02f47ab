// Full stash and host table with no path

class fhd_test_cuckoo_full extends fhd_cuckoo_base;
  acl_rule stored [$];
  acl_rule refused[$];

  function new(string name = "cuckoo_full");
    super.new(name);
  endfunction

  // Compare rules and counters
  task compare_rules(string text);
    settle();
    foreach (stored[i]) expect_acl(rule_key(stored[i]), 1'b1, stored[i].rule_id, stored[i].action);
    foreach (refused[i]) probe_rule(refused[i]);
    step(text);
  endtask

  // Insert one rule and wait
  task insert_rule(acl_rule r, int status, output bit [63:0] done);
    bit [7:0] tag = env.next_tag;
    env.acl_insert(r, status);
    settle();
    done = completion_of(tag, OpAclInsert);
  endtask

  task fill_stash();
    fhd_h3_ref::vector_q_t bases;
    fhd_h3_ref::vector_q_t keys[4];
    fhd_h3_ref::vector_t free = '0;
    acl_mask m = full_mask(1'b0);
    acl_rule base = random_rule(0, 1'b0);
    bit [63:0] done;
    int pick;
    int moves;
    int stash_used;

    // Build a closed set in tuple 0
    env.tuple_mask(0, 1'b1, 1'b0, m, StatusOk);
    free[205:174] = '1;
    free[77:46] = '1;
    free[37:6] = '1;
    bases = closed_bases(1'b0, rule_input(base, m), free);
    check(bases.size() == 4, "no closed set of ACL rows found");
    if (bases.size() != 4) return;
    foreach (bases[i]) begin
      keys[i] = fhd_h3_ref::acl_collide(bases[i], free, 20);
      check(keys[i].size() == 20, $sformatf("only %0d keys on row pair %0d", keys[i].size(), i));
    end
    progress($sformatf(
             "closed ACL set: way 0 rows %0d and %0d, way 1 rows %0d and %0d",
             fhd_h3_ref::acl_row(
                 bases[0], 0
             ),
             fhd_h3_ref::acl_row(
                 bases[3], 0
             ),
             fhd_h3_ref::acl_row(
                 bases[0], 1
             ),
             fhd_h3_ref::acl_row(
                 bases[3], 1
             )
             ));

    // Fill the four buckets
    for (int pair = 0; pair < 4; pair++) begin
      for (int n = 0; n < 2; n++) begin
        acl_rule r = rule_from(base, keys[pair][n]);
        r.rule_id = 14'(next_id);
        r.action  = action_of(next_id);
        next_id++;
        insert_rule(r, StatusOk, done);
        stored.push_back(r);
        moves += int'(done[54:49]);
        check(!done[48], $sformatf(
              "rule %0d of 8 on four free buckets went to the stash", 2 * pair + n + 1));
      end
    end
    progress($sformatf("eight rules fill the four buckets with %0d moves", moves));

    // Fill the stash
    for (int i = 0; i < 64; i++) begin
      acl_rule r = rule_from(base, keys[i%4][2+i/4]);
      r.rule_id = 14'(next_id);
      r.action  = action_of(next_id);
      next_id++;
      insert_rule(r, StatusOk, done);
      stored.push_back(r);
      check(done[48], $sformatf("rule %0d of the closed set not in the stash", 9 + i));
    end
    env.expect_register(RegStashUsed, 64, "STASH_USED");
    env.expect_register(RegStashHigh, 64, "STASH_HIGH");
    compare_rules("stash full with 64 rules");

    // Insert into a full stash
    for (int i = 0; i < 2; i++) begin
      acl_rule r = rule_from(base, keys[i+1][18]);
      r.rule_id = 14'(next_id);
      r.action  = action_of(next_id);
      next_id++;
      insert_rule(r, StatusTableFull, done);
      check(done[54:49] == 0 && !done[48], $sformatf(
            "TABLE_FULL completion %016h carries moves or the stash bit", done));
      refused.push_back(r);
      env.expect_register(RegStashUsed, 64, "STASH_USED");
      compare_rules($sformatf("ACL insert %0d refused with the stash full", i + 1));
    end

    // Place an IPv6 rule on free rows
    begin
      acl_rule r = random_rule(2, 1'b1);
      env.tuple_mask(2, 1'b1, 1'b1, full_mask(1'b1), StatusOk);
      settle();
      insert_rule(r, StatusOk, done);
      check(!done[48], "IPv6 rule on free rows went to the stash");
      stored.push_back(r);
      compare_rules("IPv6 rule beside a full stash");
    end

    // Delete one rule, then retry
    env.acl_delete(stored[0], StatusOk);
    settle();
    read_register(RegStashUsed, stash_used);
    check(stash_used == 63 || stash_used == 64, $sformatf(
          "STASH_USED reads %0d after a bucket delete", stash_used));
    progress($sformatf("bucket rule deleted, STASH_USED %0d", stash_used));
    stored.delete(0);
    pick = refused.size() - 1;
    insert_rule(refused[pick], StatusOk, done);
    stored.push_back(refused[pick]);
    refused.delete(pick);
    compare_rules("refused rule inserted after the delete");
  endtask

  task fill_hosts();
    fhd_h3_ref::vector_q_t bases;
    fhd_h3_ref::vector_q_t keys[4];
    fhd_h3_ref::vector_t free = '0;
    bit [127:0] addr[$];
    bit [127:0] base_addr = fhd_key_gen::random_addr();
    int vrf = 21;
    int moves;
    bit [63:0] done;
    free[127:0] = '1;

    // Build a closed host set under a default route
    bases = closed_bases(1'b1, fhd_h3_ref::host_key(10'(vrf), base_addr), free);
    check(bases.size() == 4, "no closed set of host rows found");
    if (bases.size() != 4) return;
    foreach (bases[i]) keys[i] = fhd_h3_ref::host_collide(10'(vrf), bases[i][127:0], 3);
    progress($sformatf(
             "closed host set: way 0 rows %0d and %0d, way 1 rows %0d and %0d",
             fhd_h3_ref::host_row(
                 10'(vrf), bases[0][127:0], 0
             ),
             fhd_h3_ref::host_row(
                 10'(vrf), bases[3][127:0], 0
             ),
             fhd_h3_ref::host_row(
                 10'(vrf), bases[0][127:0], 1
             ),
             fhd_h3_ref::host_row(
                 10'(vrf), bases[3][127:0], 1
             )
             ));
    env.route_insert(vrf, 1'b1, 128'h0, 0, 'hc_0000, StatusOk);

    // Fill the four rows
    for (int pair = 0; pair < 4; pair++) begin
      for (int n = 0; n < 2; n++) begin
        bit [7:0] tag = env.next_tag;
        addr.push_back(keys[pair][n][127:0]);
        env.host_insert(vrf, addr[$], 'hc_0100 + addr.size(), StatusOk);
        settle();
        done = completion_of(tag, OpHostInsert);
        moves += int'(done[54:49]);
      end
    end
    progress($sformatf("eight host routes fill four rows with %0d moves", moves));

    // Insert with no path
    for (int pair = 0; pair < 4; pair++) begin
      bit [7:0] tag = env.next_tag;
      env.host_insert(vrf, keys[pair][2][127:0], 'hc_0200 + pair, StatusTableFull);
      settle();
      done = completion_of(tag, OpHostInsert);
      check(done[54:49] == 0, $sformatf("TABLE_FULL host insert reports moves: %016h", done));
      foreach (addr[i]) expect_route(v6_key(vrf, addr[i]), 1'b1, 1'b1, 'hc_0101 + i);
      for (int p = 0; p < 4; p++)
      expect_route(v6_key(vrf, keys[p][2][127:0]), 1'b1, 1'b0, 'hc_0000);
      env.expect_register(RegHostRoutes, 8, "HOST_ROUTES");
      step($sformatf("host insert on row pair %0d refused, nothing changed", pair));
    end

    // Delete one, then retry
    env.host_delete(vrf, addr[0], StatusOk);
    env.host_insert(vrf, keys[3][2][127:0], 'hc_0300, StatusOk);
    settle();
    expect_route(v6_key(vrf, addr[0]), 1'b1, 1'b0, 'hc_0000);
    expect_route(v6_key(vrf, keys[3][2][127:0]), 1'b1, 1'b1, 'hc_0300);
    for (int i = 1; i < addr.size(); i++)
      expect_route(v6_key(vrf, addr[i]), 1'b1, 1'b1, 'hc_0101 + i);
    step("host route placed after a delete");
  endtask

  task run();
    watch();
    progress("ACL rules until the stash is full");
    fill_stash();
    progress("host routes with no path");
    fill_hosts();
  endtask
endclass

class fhd_test_acl_ranges_delete extends fhd_cuckoo_base;
  acl_rule rules[$];
  acl_rule live[$];
  int sports[$] = '{99, 100, 101, 149, 150, 151, 199, 200, 201};
  int dports[$] = '{299, 300, 301, 349, 350, 351, 399, 400, 401};
  bit [9:0] vrf = 10'd45;

  function new(string name = "acl_ranges_delete");
    super.new(name);
  endfunction

  // Mirror the range checkers
  static function bit hits(int index, int sport, int dport);
    case (index)
      10: return sport >= 100 && sport <= 200;
      11: return dport >= 300 && dport <= 400;
      12: return sport == 150;
      13: return dport == 350;
      default: return 1'b0;
    endcase
  endfunction

  function bit rule_hits(acl_rule r, int sport, int dport);
    if (r.range0_used && !hits(r.range0_index, sport, dport)) return 1'b0;
    if (r.range1_used && !hits(r.range1_index, sport, dport)) return 1'b0;
    return 1'b1;
  endfunction

  // Check every bound pair
  task check_grid();
    foreach (sports[i]) begin
      foreach (dports[j]) begin
        key_item k = any_key(vrf, 1'b0);
        bit hit = 1'b0;
        acl_rule best;
        k.proto = 8'd51;
        k.dst[31:0] = rules[0].dst[31:0];
        k.sport = 16'(sports[i]);
        k.dport = 16'(dports[j]);
        foreach (live[n]) begin
          if (!rule_hits(live[n], sports[i], dports[j])) continue;
          if (hit && (live[n].rule_priority < best.rule_priority ||
                      (live[n].rule_priority == best.rule_priority &&
                       live[n].rule_id > best.rule_id)))
            continue;
          hit  = 1'b1;
          best = live[n];
        end
        expect_acl(k, hit, hit ? best.rule_id : 0, hit ? best.action : 0);
      end
    end
    begin
      key_item k = any_key(vrf + 1, 1'b0);
      k.proto = 8'd51;
      k.dst[31:0] = rules[0].dst[31:0];
      expect_acl(k, 1'b0, 0, 0);
    end
  endtask

  // Bound STASH_USED
  task check_stash(inout int last, input string text);
    int stash_used;
    int least = (live.size() > 4) ? live.size() - 4 : 0;
    read_register(RegStashUsed, stash_used);
    check(stash_used >= least && stash_used <= last && stash_used <= live.size(), $sformatf(
          "STASH_USED reads %0d with %0d rules on one key, %0d before (%s)",
          stash_used,
          live.size(),
          last,
          text
          ));
    progress($sformatf("%s: %0d rules, STASH_USED %0d", text, live.size(), stash_used));
    last = stash_used;
  endtask

  task insert_all(int order[$]);
    int stash_count;
    foreach (order[i]) begin
      bit [ 7:0] tag = env.next_tag;
      bit [63:0] done;
      env.acl_insert(rules[order[i]], StatusOk);
      settle();
      done = completion_of(tag, OpAclInsert);
      if (done[48]) stash_count++;
      live.push_back(rules[order[i]]);
    end
    check(stash_count >= 4, $sformatf("%0d of 8 rules on one key in the stash", stash_count));
    progress($sformatf("8 rules inserted in order %p, %0d in the stash", order, stash_count));
  endtask

  task delete_all(int order[$]);
    int last = 64;
    check_stash(last, "before the deletes");
    foreach (order[i]) begin
      acl_rule r = rules[order[i]];
      acl_rule wrong = r;

      // Delete a near miss
      if (r.range0_used) wrong.range0_index = 6'd40;
      else wrong.range0_used = 1'b1;
      env.acl_delete(wrong, StatusNotFound);

      // Delete with another unused index
      if (!r.range1_used) r.range1_index = 6'($urandom_range(1, 63));
      env.acl_delete(r, StatusOk);
      settle();
      for (int n = live.size() - 1; n >= 0; n--) if (live[n].rule_id == r.rule_id) live.delete(n);
      check_grid();
      settle();
      check_stash(last, $sformatf("rule %0d deleted", r.rule_id));
      env.check_counters();
    end
    env.acl_delete(rules[order[0]], StatusNotFound);
    settle();
  endtask

  task run();
    int refs[8][2] = '{
        '{-1, -1},
        '{10, -1},
        '{-1, 11},
        '{10, 11},
        '{11, 10},
        '{12, -1},
        '{-1, 13},
        '{12, 13}
    };
    int priorities[$] = '{1, 2, 3, 4, 5, 6, 7, 8};
    int order[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
    acl_mask m = no_mask();
    watch();

    // Configure ranges and tuple 3
    env.range_write(10, 1'b0, 100, 200, StatusOk);
    env.range_write(11, 1'b1, 300, 400, StatusOk);
    env.range_write(12, 1'b0, 150, 150, StatusOk);
    env.range_write(13, 1'b1, 350, 350, StatusOk);
    m.vrf   = '1;
    m.proto = '1;
    m.dst   = {96'h0, 32'hffff_0000};
    env.tuple_mask(3, 1'b1, 1'b0, m, StatusOk);
    priorities.shuffle();
    for (int i = 0; i < 8; i++) begin
      acl_rule r = make_rule(3, 1'b0, refs[i][0], refs[i][1], 500 + i, priorities[i]);
      r.vrf = vrf;
      r.proto = 8'd51;
      r.dst[31:16] = 16'h0a2d;
      r.src[127:32] = '0;
      r.dst[127:32] = '0;
      if (!r.range0_used) r.range0_index = 6'($urandom());
      rules.push_back(r);
    end
    settle();

    // Run two shuffled rounds
    for (int round = 0; round < 2; round++) begin
      progress($sformatf("round %0d, priorities %p", round + 1, priorities));
      order.shuffle();
      insert_all(order);
      check_grid();
      step("every rule looked up");
      order.shuffle();
      delete_all(order);
      check_grid();
      env.expect_register(RegStashUsed, 0, "STASH_USED");
      step($sformatf("round %0d: every rule deleted", round + 1));
      priorities.shuffle();
      foreach (rules[i]) rules[i].rule_priority = 16'(priorities[i]);
    end

    // Delete under traffic
    foreach (rules[i]) env.acl_insert(rules[i], StatusOk);
    settle();
    env.key_generator.rule_weight = 90;
    env.start_traffic();
    for (int i = 0; i < 8; i++) begin
      env.acl_delete(rules[i], StatusOk);
      env.cycles(300);
    end
    env.stop_traffic();
    step("deleted under traffic");
  endtask
endclass

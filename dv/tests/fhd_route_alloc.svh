// Pool exhaustion and the delete reserve

class fhd_route_alloc_limits extends fhd_route_base;
  int group_size = 10;
  int groups_per_root = 9;
  int group_limit;
  int class_counts[$] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 11, 13, 16, 19, 23, 28, 35, 43, 53, 64};
  int class_vrf = 1;
  int inserts;

  // Root prefixes of the level-0 fill, one per VRF and family
  bit [127:0] root_addr[2048];
  int root_length[2048];

  function new(string name = "route_alloc_limits");
    super.new(name);
    strict_no_space = 1'b0;
  endfunction

  // IPv6 /12 under level-1 child a and level-2 child b
  static function bit [127:0] level2_addr(int a, int b);
    bit [127:0] addr = fhd_key_gen::random_addr();
    addr[127:122] = 6'(a);
    addr[121:116] = 6'(b);
    return addr;
  endfunction

  // Insert, wait, compare the occupancy registers; returns 1 on NO_SPACE
  task insert_one(int vrf, bit v6, bit [127:0] addr, int length, int expect_status,
                  output bit no_space);
    route_one(OpRouteInsert, vrf, v6, addr, length, $urandom_range((1 << 20) - 1), expect_status);
    env.check_route_counts();
    no_space = !env.model.changed[env.model.version] &&
        !env.model.route_present(v6, 10'(vrf), length, addr, env.model.version - 1);
    inserts++;
    if (inserts % 100 == 0) quiet_point();
  endtask

  // Level-2 pool: arrays of every class, then ten-entry arrays until an insert fails
  task exhaust_level2();
    bit no_space;
    int group = 0;
    progress($sformatf("level-2 arrays of every class up to 66 words in VRF %0d", class_vrf));
    foreach (class_counts[k])
      for (int j = 0; j < class_counts[k]; j++)
        insert_one(class_vrf, 1'b1, level2_addr(k, j), 12, StatusOk, no_space);
    quiet_point();
    progress($sformatf("every class built, POOL_FREE%s", pool_text()));

    progress($sformatf("filling level 2 with arrays of %0d entries", group_size));
    no_space = 1'b0;
    while (!no_space && group < group_limit) begin
      int vrf = class_vrf + 1 + group / groups_per_root;
      for (int j = 0; j < group_size && !no_space; j++)
      insert_one(vrf, 1'b1, level2_addr(group % groups_per_root, j), 12, StatusAny, no_space);
      group++;
      if (group % 25 == 0)
        progress(
            $sformatf(
            "%0d groups, %0d inserts, POOL_FREE[2] last read %0d", group, inserts, free_words[2]));
    end
    quiet_point();
    check(no_space && no_space_index.size() > 0, $sformatf("no NO_SPACE after %0d inserts", inserts
          ));
    if (no_space_index.size() > 0) begin
      int index = no_space_index[0];
      int used[PoolCount];
      int need[PoolCount];
      string short_pools = "";
      env.model.insert_need(index - 1, env.scoreboard.commands[index-1], used, need);
      for (int p = 0; p < PoolCount; p++)
      if (p != 2 && used[p] + need[p] > fhd_model::pool_capacity(p))
        short_pools = {short_pools, $sformatf(" %0d", p)};
      check(need[2] > 0 && short_pools == "", $sformatf(
            "NO_SPACE not caused by pool 2: needs %0d words there, pools short by words:%s",
            need[2],
            short_pools
            ));
      progress($sformatf(
               "first NO_SPACE needed a %0d-word block in pool 2 with %0d words free",
               need[2],
               fhd_model::pool_capacity(
                   2
               ) - used[2]
               ));
    end
    progress($sformatf("NO_SPACE after %0d inserts, POOL_FREE%s", inserts, pool_text()));
  endtask

  // Deletes from arrays of every class need the reserve of a full pool
  task delete_every_class();
    progress("deleting one route from every array class, back to back");
    foreach (class_counts[k])
      env.route_delete(class_vrf, 1'b1, level2_addr(k, class_counts[k] - 1), 12, StatusOk);
    wait_commands();
    env.check_route_counts();

    // Same class again before the first old block is released
    progress("three deletes from the 63-entry array, back to back");
    for (int j = 62; j >= 60; j--)
      env.route_delete(class_vrf, 1'b1, level2_addr(class_counts.size() - 1, j), 12, StatusOk);
    wait_commands();
    quiet_point();
    progress($sformatf("deletes done, POOL_FREE%s", pool_text()));

    // Put some back, NO_SPACE only where the model agrees
    foreach (class_counts[k])
      if (k % 3 == 0) env.route_insert(class_vrf, 1'b1, level2_addr(k, class_counts[k] - 1), 12, 7);
    wait_commands();
    quiet_point();
    progress($sformatf(
             "re-inserts done, %0d NO_SPACE in all, POOL_FREE%s", no_space_count, pool_text()));
  endtask

  // Level 0: one route in every VRF of both families
  task fill_level0();
    bit no_space;
    int lengths_v4[$] = '{0, 0, 8, 16, 24, 32};
    int lengths_v6[$] = '{0, 0, 32, 48, 64, 66};
    progress("one route in each of 1,024 VRFs, both families");
    for (int vrf = 0; vrf < 1024; vrf++)
      for (int family = 0; family < 2; family++) begin
        int slot = 2 * vrf + family;
        bit v6 = 1'(family);
        root_length[slot] = v6 ? lengths_v6[$urandom_range(5)] : lengths_v4[$urandom_range(5)];
        root_addr[slot]   = v6 ? fhd_key_gen::random_addr() : {96'h0, 32'($urandom())};
        insert_one(vrf, v6, root_addr[slot], root_length[slot], StatusOk, no_space);
        if (slot % 512 == 511)
          progress($sformatf("%0d roots, POOL_FREE[0] last read %0d", slot + 1, free_words[0]));
      end
    quiet_point();
    check(free_words[0] == 0, $sformatf(
          "POOL_FREE[0] reads %0d with every root taken", free_words[0]));
    progress($sformatf("level 0 full, POOL_FREE%s", pool_text()));
  endtask

  // Free a root and take it again at once, before its release
  task root_turnover();
    int a = 2 * $urandom_range(1023);
    int b = 2 * $urandom_range(1023) + 1;
    int c = 2 * $urandom_range(1023);
    while (c == a) c = 2 * $urandom_range(1023);
    progress($sformatf("VRF %0d IPv4 root freed and taken again at once", a / 2));
    env.route_delete(a / 2, 1'b0, root_addr[a], root_length[a], StatusOk);
    env.route_insert(a / 2, 1'b0, root_addr[a] ^ 128'h8000_0000, 1, 'h0a0a0, StatusOk);
    wait_commands();
    env.check_route_counts();

    progress($sformatf(
             "VRF %0d IPv6 and VRF %0d IPv4 freed, then taken the other way round", b / 2, c / 2));
    env.route_delete(b / 2, 1'b1, root_addr[b], root_length[b], StatusOk);
    env.route_delete(c / 2, 1'b0, root_addr[c], root_length[c], StatusOk);
    env.route_insert(b / 2, 1'b1, fhd_key_gen::random_addr(), 5, 'h0b0b0, StatusOk);
    env.route_insert(c / 2, 1'b0, {96'h0, 32'($urandom())}, 20, 'h0c0c0, StatusOk);
    wait_commands();
    quiet_point();
    check(free_words[0] == 0, $sformatf("POOL_FREE[0] reads %0d after the turnover", free_words[0]
          ));
    progress($sformatf("turnover done, POOL_FREE%s", pool_text()));
  endtask

  task run();
    // Allow enough ten-entry groups to fill pool 2 whatever its size
    group_limit = fhd_model::pool_capacity(2) / group_size + 100;
    void'($value$plusargs("groups=%d", group_limit));
    traffic('{class_vrf, class_vrf + 1, class_vrf + 2});
    exhaust_level2();
    delete_every_class();
    finish();

    // Level 0 after a reset
    env.reset_dut(16);
    scanned = 0;
    no_space_index.delete();
    traffic('{0, 1, 511, 1023});
    fill_level0();
    root_turnover();
    finish();
  endtask
endclass

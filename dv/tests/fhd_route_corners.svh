// Route corner cases under lookups

class fhd_route_corners extends fhd_route_base;
  int rounds = 8;
  int worst_limit = 2000;

  function new(string name = "route_corners");
    super.new(name);
  endfunction

  // Keys inside, at the edges of and just outside a prefix
  function void prefix_keys(int vrf, bit v6, bit [127:0] prefix, int length, ref key_item keys[$]);
    bit [127:0] ones = v6 ? '1 : {96'h0, 32'hffff_ffff};
    bit [127:0] keep = fhd_model::prefix_mask(v6, length);
    bit [127:0] first = prefix & keep;
    bit [127:0] last = first | (ones & ~keep);
    keys.push_back(make_key(vrf, v6, first));
    keys.push_back(make_key(vrf, v6, last));
    keys.push_back(make_key(vrf, v6, first - 1));
    keys.push_back(make_key(vrf, v6, last + 1));
    repeat (4) keys.push_back(make_key(vrf, v6, address_in(v6, prefix, length)));
  endfunction

  // Delete the last prefix of a node while keys walk through it
  task delete_under_walk(string what, int vrf, bit v6, bit [127:0] prefix, int length,
                         int others[$]);
    key_item keys[$];
    int index;
    longint keys_before;
    longint keys_during;
    longint started;
    longint elapsed;
    prefix_keys(vrf, v6, prefix, length, keys);
    foreach (others[i]) prefix_keys(vrf, v6, prefix, others[i], keys);
    start_flood(keys);
    env.cycles(90);
    keys_before = env.scoreboard.accepted_keys;
    started = env.sys.cycle;
    env.route_delete(vrf, v6, prefix, length, StatusOk);
    index = env.last_command();
    wait_commands();
    keys_during = env.scoreboard.accepted_keys - keys_before;
    elapsed = env.sys.cycle - started;
    env.cycles(100);
    stop_flood();
    env.wait_quiet();

    // Five keys in every six cycles while the delete ran
    check(keys_during * 6 >= elapsed * 5 - 12, $sformatf(
          "%s: %0d keys accepted in the %0d cycles of the delete", what, keys_during, elapsed));
    progress($sformatf(
             "%s: /%0d deleted in %0d cycles under %0d lookups",
             what,
             length,
             env.update_time(
                 index
             ),
             keys_during
             ));
  endtask

  // Case 1: node emptied by the delete of its last prefix
  task last_prefix_cases();
    bit [127:0] v6_prefix = fhd_key_gen::random_addr();
    bit [127:0] v4_prefix = {96'h0, 32'($urandom())};
    bit [127:0] deep = fhd_key_gen::random_addr();
    int vrf = 100;

    progress("deleting the last prefix of a node under lookups");
    env.route_insert(vrf, 1'b1, fhd_key_gen::random_addr(), 0, 'h10000, StatusOk);
    env.route_insert(vrf, 1'b0, fhd_key_gen::random_addr(), 0, 'h10001, StatusOk);

    // Lone /40: levels 1 to 6 hold nothing else
    env.route_insert(vrf, 1'b1, v6_prefix, 40, 'h10040, StatusOk);
    env.wait_quiet();
    delete_under_walk("lone IPv6 /40", vrf, 1'b1, v6_prefix, 40, '{0});

    // Lone /24, trie length 29 at level 4
    env.route_insert(vrf, 1'b0, v4_prefix, 24, 'h10024, StatusOk);
    env.wait_quiet();
    delete_under_walk("lone IPv4 /24", vrf, 1'b0, v4_prefix, 24, '{0});

    // Lone /66 in a level-10 node
    env.route_insert(vrf, 1'b1, deep, 66, 'h10066, StatusOk);
    env.wait_quiet();
    delete_under_walk("lone IPv6 /66", vrf, 1'b1, deep, 66, '{0});

    // Last internal prefix of a node that keeps a child
    env.route_insert(vrf, 1'b1, deep, 48, 'h10048, StatusOk);
    env.route_insert(vrf, 1'b1, deep, 61, 'h10061, StatusOk);
    env.wait_quiet();
    delete_under_walk("/48 above a /61", vrf, 1'b1, deep, 48, '{61, 0});

    // Last child of a node that keeps its prefix
    env.route_insert(vrf, 1'b1, deep, 36, 'h10036, StatusOk);
    env.wait_quiet();
    delete_under_walk("/61 below a /36", vrf, 1'b1, deep, 61, '{36, 0});

    // Last route of a VRF and family, the root goes
    env.route_insert(vrf + 1, 1'b0, v4_prefix, 16, 'h10116, StatusOk);
    env.wait_quiet();
    delete_under_walk("only route of VRF 101", vrf + 1, 1'b0, v4_prefix, 16, '{});
    quiet_point();
  endtask

  // Case 2: default routes replaced under keys that fall through to them
  task default_replace();
    key_item keys[$];
    bit [127:0] v6_prefix = fhd_key_gen::random_addr();
    bit [127:0] v4_prefix = {96'h0, 32'($urandom())};
    int vrf = 200;
    progress("replacing the /0 of both families under lookups");
    env.route_insert(vrf, 1'b0, fhd_key_gen::random_addr(), 0, 'h20000, StatusOk);
    env.route_insert(vrf, 1'b1, fhd_key_gen::random_addr(), 0, 'h20001, StatusOk);
    env.route_insert(vrf, 1'b0, v4_prefix, 8, 'h20008, StatusOk);
    env.route_insert(vrf, 1'b0, v4_prefix, 24, 'h20024, StatusOk);
    env.route_insert(vrf, 1'b1, v6_prefix, 32, 'h20032, StatusOk);
    env.route_insert(vrf, 1'b1, v6_prefix, 64, 'h20064, StatusOk);
    env.wait_quiet();
    prefix_keys(vrf, 1'b0, v4_prefix, 0, keys);
    prefix_keys(vrf, 1'b0, v4_prefix, 8, keys);
    prefix_keys(vrf, 1'b1, v6_prefix, 0, keys);
    prefix_keys(vrf, 1'b1, v6_prefix, 32, keys);
    start_flood(keys);
    env.cycles(60);
    for (int i = 0; i < 4 * rounds; i++) begin
      bit v6 = 1'(i % 2);
      env.route_replace(vrf, v6, fhd_key_gen::random_addr(), 0, 'h21000 + i, StatusOk);
      if (i % 4 == 3) wait_commands();
    end
    wait_commands();
    env.cycles(100);
    stop_flood();
    env.wait_quiet();
    progress($sformatf("%0d replaces of /0 done, %0d errors", 4 * rounds, env.errors()));
  endtask

  // Case 3: an insert or a host insert followed at once by a /0 replace
  task insert_then_default();
    int vrf = 300;
    progress("route and host inserts followed at once by a /0 replace");
    env.route_insert(vrf, 1'b0, fhd_key_gen::random_addr(), 0, 'h30000, StatusOk);
    env.route_insert(vrf, 1'b1, fhd_key_gen::random_addr(), 0, 'h30001, StatusOk);
    env.wait_quiet();
    for (int i = 0; i < 2 * rounds; i++) begin
      key_item keys[$];
      bit v6 = 1'(i % 2);
      int lengths_v4[$] = '{32, 1, 24, 7};
      int lengths_v6[$] = '{66, 7, 60, 128};
      int length = v6 ? lengths_v6[(i/2)%4] : lengths_v4[(i/2)%4];
      bit [127:0] addr = v6 ? fhd_key_gen::random_addr() : {96'h0, 32'($urandom())};
      prefix_keys(vrf, v6, addr, (length == 128) ? 128 : length, keys);
      prefix_keys(vrf, v6, ~addr, 1, keys);
      start_flood(keys);
      env.cycles(60);
      if (length == 128) env.host_insert(vrf, addr, 'h31000 + i, StatusOk);
      else if (env.model.find_route(v6, 10'(vrf), length, addr) >= 0)
        env.route_insert(vrf, v6, addr, length, 'h32000 + i, StatusExists);
      else env.route_insert(vrf, v6, addr, length, 'h32000 + i, StatusOk);
      env.route_replace(vrf, v6, fhd_key_gen::random_addr(), 0, 'h33000 + i, StatusOk);
      wait_commands();
      env.cycles(100);
      stop_flood();
      env.wait_quiet();
    end
    progress($sformatf("%0d insert and replace pairs done, %0d errors", 2 * rounds, env.errors()));
  endtask

  // Case 4: an ACL insert followed at once by a route replace
  task acl_then_replace();
    acl_mask m = '{default: 0};
    int vrf = 400;
    bit [127:0] prefix = {96'h0, 32'($urandom())};
    progress("ACL inserts followed at once by a route replace");
    m.vrf   = '1;
    m.dst   = {96'h0, 32'hffff_ff00};
    m.proto = '1;
    env.tuple_mask(0, 1'b1, 1'b0, m, StatusOk);
    env.route_insert(vrf, 1'b0, prefix, 16, 'h40016, StatusOk);
    env.wait_quiet();
    for (int i = 0; i < 2 * rounds; i++) begin
      key_item keys[$];
      acl_rule r = '{default: 0};
      r.tuple = 0;
      r.vrf = 10'(vrf);
      r.dst = address_in(1'b0, prefix, 16);
      r.proto = 8'(6 + i);
      r.rule_id = 14'(100 + i);
      r.rule_priority = 16'(i);
      r.action = 8'(i + 1);
      prefix_keys(vrf, 1'b0, prefix, 16, keys);
      for (int j = 0; j < 8; j++) begin
        key_item k = make_key(vrf, 1'b0, r.dst ^ 128'(j % 4));
        k.proto = r.proto;
        keys.push_back(k);
      end
      start_flood(keys);
      env.cycles(60);
      env.acl_insert(r, StatusOk);
      env.route_replace(vrf, 1'b0, prefix, 16, 'h41000 + i, StatusOk);
      wait_commands();
      env.cycles(100);
      stop_flood();
      env.wait_quiet();
    end
    progress($sformatf("%0d ACL insert and replace pairs done, %0d errors", 2 * rounds, env.errors()
             ));
  endtask

  // Case 5: the full level-10 array, 63 internal and 64 /66 prefixes under one /60
  task full_level10();
    int vrf = 500;
    bit [127:0] top = fhd_key_gen::random_addr() & fhd_model::prefix_mask(1'b1, 60);
    bit [127:0] addrs[$];
    int lengths[$];
    int order[$];
    int times[$];
    int index;
    int worst_insert = 0;
    int last_insert;
    int delete_time;
    int replace_time;
    int reinsert_time;
    int pick;

    progress($sformatf("full level-10 array under %032h/60", top));
    for (int l = 0; l <= 5; l++)
      for (int v = 0; v < (1 << l); v++) begin
        addrs.push_back(top | (128'(v) << (68 - l)));
        lengths.push_back(60 + l);
      end
    for (int v = 0; v < 64; v++) begin
      addrs.push_back(top | (128'(v) << 62));
      lengths.push_back(66);
    end
    foreach (addrs[i]) order.push_back(i);
    order.shuffle();

    // One insert at a time at full lookup load
    env.route_insert(vrf, 1'b1, fhd_key_gen::random_addr(), 0, 'h50000, StatusOk);
    traffic('{vrf});
    foreach (order[i]) begin
      route_one(OpRouteInsert, vrf, 1'b1, with_junk(1'b1, addrs[order[i]], lengths[order[i]]),
                lengths[order[i]], 'h51000 + order[i], StatusOk);
      index = env.last_command();
      times.push_back(env.update_time(index));
      if (times[$] > worst_insert) worst_insert = times[$];
      if ((i + 1) % 32 == 0)
        progress($sformatf("%0d of 127 inserted, longest so far %0d cycles", i + 1, worst_insert));
    end
    last_insert = times[$];

    // Replace, delete and insert on the full array
    pick = $urandom_range(126);
    route_one(OpRouteReplace, vrf, 1'b1, addrs[pick], lengths[pick], 'h52000, StatusOk);
    replace_time = env.update_time(env.last_command());
    pick = $urandom_range(126);
    route_one(OpRouteDelete, vrf, 1'b1, addrs[pick], lengths[pick], 0, StatusOk);
    delete_time = env.update_time(env.last_command());
    route_one(OpRouteInsert, vrf, 1'b1, addrs[pick], lengths[pick], 'h53000, StatusOk);
    reinsert_time = env.update_time(env.last_command());

    progress($sformatf(
             "127th insert (/%0d) %0d cycles, replace %0d, delete from 127 %0d, insert of 127th again %0d, longest insert %0d",
             lengths[order[126]],
             last_insert,
             replace_time,
             delete_time,
             reinsert_time,
             worst_insert
             ));
    check(last_insert > 0 && last_insert < worst_limit, $sformatf(
          "127th insert took %0d cycles", last_insert));
    check(delete_time > 0 && delete_time < worst_limit, $sformatf(
          "delete from the full array took %0d cycles", delete_time));
    check(replace_time > 0 && replace_time < worst_limit, $sformatf(
          "replace in the full array took %0d cycles", replace_time));
    check(reinsert_time > 0 && reinsert_time < worst_limit, $sformatf(
          "insert into the full array took %0d cycles", reinsert_time));
    check(worst_insert < worst_limit, $sformatf("an insert took %0d cycles", worst_insert));

    // Empty the array again, deletes timed too
    order.shuffle();
    foreach (order[i]) begin
      route_one(OpRouteDelete, vrf, 1'b1, addrs[order[i]], lengths[order[i]], 0, StatusOk);
      index = env.last_command();
      check(env.update_time(index) < worst_limit, $sformatf(
            "delete %0d of 127 took %0d cycles", i + 1, env.update_time(index)));
    end
    env.stop_traffic();
    quiet_point();
    progress("full level-10 array emptied");
  endtask

  task run();
    void'($value$plusargs("rounds=%d", rounds));
    last_prefix_cases();
    default_replace();
    insert_then_default();
    acl_then_replace();
    quiet_point();
    full_level10();
    finish();
  endtask
endclass

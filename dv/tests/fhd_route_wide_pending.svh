// Full 127-entry result arrays updated while releases are due

// Each timed update of a full level-7 or level-10 result array is queued right behind a few
// deletes that unlink blocks in the level-7, level-10 and result pools. The test shows from the
// lookups that the publishing write of the delete just before came at most 64 cycles before the
// timed update started, so that delete's releases fall due while the update runs.
class fhd_route_wide_pending extends fhd_route_step_base;
  int rounds = 4;
  int makers_per_update = 3;
  int wide_vrf[2];
  bit [127:0] wide_node[2];
  int wide_level[2] = '{7, 10};
  bit [127:0] wide_addr[2][$];
  int wide_length[2][$];
  int maker_vrf;
  bit [127:0] maker_base;
  bit [127:0] maker_addr[$];
  int maker_next;
  int longest_wide[2];
  int shown_pending[2];
  int timed_count[2];
  longint timed_sum[2];

  function new(string name = "route_wide_pending");
    super.new(name);
  endfunction

  // Prefixes of a full array: 63 internal and 64 /48s under a /42, or 64 /66s under a /60
  task plan_array(int which);
    int base = (wide_level[which] == 7) ? 42 : 60;
    bit [127:0] node = fhd_key_gen::random_addr() & fhd_model::prefix_mask(1'b1, base);
    int low = 127 - base;
    wide_node[which] = node;
    for (int l = 0; l < 6; l++)
      for (int v = 0; v < (1 << l); v++) begin
        bit [127:0] addr = node;
        if (l > 0) addr[low-:6] = 6'(v << (6 - l));
        wide_addr[which].push_back(addr);
        wide_length[which].push_back(base + l);
      end
    for (int c = 0; c < 64; c++) begin
      bit [127:0] addr = node;
      addr[low-:6] = 6'(c);
      wide_addr[which].push_back(addr);
      wide_length[which].push_back(base + 6);
    end
  endtask

  // Lone /61s, eight under each of eight level-6 nodes: each holds a one-row level-10 block, a
  // result word and an entry of an eight-entry level-7 array
  function bit [127:0] maker(int index);
    bit [127:0] addr = maker_base;
    addr[97:92] = 6'(index / 8);
    addr[91:86] = 6'(index % 8);
    addr[73:68] = 6'($urandom_range(63));
    return addr;
  endfunction

  task load();
    maker_vrf  = 700 + $urandom_range(99);
    maker_base = fhd_key_gen::random_addr() & fhd_model::prefix_mask(1'b1, 30);
    for (int which = 0; which < 2; which++) begin
      wide_vrf[which] = 500 + 100 * which + $urandom_range(99);
      plan_array(which);
      progress($sformatf(
               "level-%0d array of 127 results in VRF %0d under %032h",
               wide_level[which],
               wide_vrf[which],
               wide_node[which]
               ));
      foreach (wide_addr[which][i]) begin
        throttle(4);
        env.route_insert(wide_vrf[which], 1'b1, with_junk(
                         1'b1, wide_addr[which][i], wide_length[which][i]), wide_length[which][i],
                         'h6_0000 | (which << 8) | i, StatusOk);
        if (i % 8 == 0)
          add_prefix_keys(wide_vrf[which], 1'b1, wide_addr[which][i], wide_length[which][i]);
      end
    end
    for (int i = 0; i < 64; i++) begin
      maker_addr.push_back(maker(i));
      throttle(4);
      env.route_insert(maker_vrf, 1'b1, with_junk(1'b1, maker_addr[i], 61), 61, 'h7_0000 | i,
                       StatusOk);
      add_prefix_keys(maker_vrf, 1'b1, maker_addr[i], 61);
    end
    wait_commands();
    compare_model();
    trim();
    progress($sformatf(
             "arrays and %0d lone /61s loaded, POOL_FREE%s", maker_addr.size(), pool_text()));
  endtask

  // Queue the deletes, then the timed command right behind them, and judge the timing. A lead
  // entry other than -1 is deleted from the other array right before the timed command.
  task timed(int which, bit [7:0] opcode, int entry, string what, int lead = -1);
    int first_maker;
    int last_maker;
    int index;
    int taken;
    longint started;
    longint margin;
    int vrf = wide_vrf[which];
    bit [127:0] addr = wide_addr[which][entry];
    int length = wide_length[which][entry];

    key_item keys[$];
    key_item saved[$] = probe_keys;

    // Flood only keys of the routes deleted ahead of the update, so that the last key to see a
    // route still present comes close before its publishing write
    probe_keys.delete();
    for (int m = 0; m < makers_per_update; m++)
      add_prefix_keys(maker_vrf, 1'b1, maker_addr[(maker_next+m)%maker_addr.size()], 61);
    if (lead >= 0)
      add_prefix_keys(wide_vrf[1-which], 1'b1, wide_addr[1-which][lead],
                      wide_length[1-which][lead]);
    keys = probe_keys;
    probe_keys = saved;
    start_flood(keys);

    // Deletes of lone /61s, each unlinking blocks in pools 7, 10 and 11
    first_maker = env.last_command() + 1;
    for (int m = 0; m < makers_per_update; m++) begin
      env.route_delete(maker_vrf, 1'b1, with_junk(1'b1, maker_addr[maker_next], 61), 61, StatusOk);
      maker_next = (maker_next + 1) % maker_addr.size();
    end
    if (lead >= 0)
      env.route_delete(wide_vrf[1-which], 1'b1, with_junk(
                       1'b1, wide_addr[1-which][lead], wide_length[1-which][lead]),
                       wide_length[1-which][lead], StatusOk);
    last_maker = env.last_command();
    env.scoreboard.watch(last_maker);
    if (opcode == OpRouteInsert)
      env.route_insert(vrf, 1'b1, with_junk(1'b1, addr, length), length,
                       'h6_8000 | (which << 8) | entry, StatusOk);
    else env.route_delete(vrf, 1'b1, with_junk(1'b1, addr, length), length, StatusOk);
    index = env.last_command();
    wait_commands();

    // Let the keys that straddle the last delete come back, then put its lone /61 back
    env.cycles(200);
    flood_probes();
    taken   = env.update_time(index);
    started = env.scoreboard.presented[index-2];
    if (env.scoreboard.last_beat[index-1] > started) started = env.scoreboard.last_beat[index-1];
    margin = env.scoreboard.watched_last_before + 64 - started;
    timed_count[which]++;
    timed_sum[which] += taken;
    if (taken > longest_wide[which]) longest_wide[which] = taken;
    check(env.scoreboard.watched_last_before >= 0, $sformatf(
          "%s: no key showed the table before the delete ahead of it, so its publishing write is not placed",
          what
          ));
    if (env.scoreboard.watched_last_before >= 0 && margin > 0) shown_pending[which]++;
    check(margin > 0, $sformatf(
          "%s: the delete ahead of it published by cycle %0d at the latest, so its releases were due by cycle %0d, before the update started in cycle %0d",
          what,
          env.scoreboard.watched_last_before,
          env.scoreboard.watched_last_before + 64,
          started
          ));
    check(taken <= update_limit, $sformatf(
          "%s took %0d cycles, over the %0d-cycle limit", what, taken, update_limit));
    progress($sformatf(
             "%s: %0d cycles (limit %0d), behind deletes %0d to %0d; a key accepted in cycle %0d still saw the last delete undone, so its releases fall due after cycle %0d, %0d cycles into the update",
             what,
             taken,
             update_limit,
             first_maker,
             last_maker,
             env.scoreboard.watched_last_before,
             env.scoreboard.watched_last_before + 64,
             margin
             ));
    env.scoreboard.watch(0);
    for (int m = first_maker; m < first_maker + makers_per_update; m++) begin
      fhd_command c = env.scoreboard.commands[m-1];
      env.route_insert(maker_vrf, 1'b1, c.addr, 61, 'h7_8000 | m, StatusOk);
    end
    if (lead >= 0)
      env.route_insert(wide_vrf[1-which], 1'b1, wide_addr[1-which][lead],
                       wide_length[1-which][lead], 'h6_9000 | lead, StatusOk);
    wait_commands();
    compare_model();
    trim();
  endtask

  // The reduced result pool has no room for two full arrays and the copy of one, because its
  // freed blocks stay on the lists of their own classes
  function bit full_bench();
`ifdef FHD_REDUCED
    check(1'b0, "this test needs the full-size testbench (make tb)");
    return 1'b0;
`else
    return 1'b1;
`endif
  endfunction

  task run();
    if (!full_bench()) return;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("makers=%d", makers_per_update));
    load();
    flood_probes();
    env.cycles(200);

    // A delete from each full array and the insert that fills it again, then the same behind
    // the other array's delete, so that its 127-word block is due in the result pool as well.
    // That delete takes a /48 or /66 with probe keys, because the 64 of them cover the whole
    // node and hide the delete of any shorter prefix from every key.
    for (int round = 0; round < rounds; round++) begin
      for (int which = 0; which < 2; which++) begin
        int entry = $urandom_range(126);
        string label = $sformatf("level-%0d delete, 127 to 126 entries", wide_level[which]);
        timed(which, OpRouteDelete, entry, label);
        label = $sformatf("level-%0d insert, 126 to 127 entries", wide_level[which]);
        timed(which, OpRouteInsert, entry, label);
      end
      for (int which = 0; which < 2; which++) begin
        int entry = $urandom_range(126);
        string label = $sformatf(
            "level-%0d insert, 126 to 127 entries, behind a level-%0d delete from 127",
            wide_level[which],
            wide_level[1-which]
        );
        route_one(OpRouteDelete, wide_vrf[which], 1'b1, wide_addr[which][entry],
                  wide_length[which][entry], 0, StatusOk);
        timed(which, OpRouteInsert, entry, label, 64 + 8 * $urandom_range(7));
      end
      progress($sformatf(
               "round %0d of %0d, longest level-7 %0d and level-10 %0d cycles",
               round + 1,
               rounds,
               longest_wide[0],
               longest_wide[1]
               ));
    end

    for (int which = 0; which < 2; which++)
      progress($sformatf(
               "level-%0d: %0d timed updates of a full array with releases due, mean %0d, longest %0d cycles against the %0d-cycle limit; releases shown due inside %0d of them",
               wide_level[which],
               timed_count[which],
               int'(timed_sum[which] / timed_count[which]),
               longest_wide[which],
               update_limit,
               shown_pending[which]
               ));
    finish_steps();
  endtask
endclass

// Route update time at full lookup load

class fhd_route_latency extends fhd_route_churn;
  int measured   = 1000;
  int mean_limit = 400;
  int max_limit  = 2000;

  function new(string name = "route_latency");
    super.new(name);
    table_size = 2500;
  endfunction

  task run();
    route_entry live[$];
    int first;
    int last;
    int count = 0;
    longint sum = 0;
    int longest = 0;
    int longest_index = 0;
    int spread[5] = '{default: 0};
    longint ready_before;
    longint keys_before;
    longint ready_during;
    longint keys_during;
    int mean;
    void'($value$plusargs("routes=%d", table_size));
    void'($value$plusargs("commands=%d", measured));
    vrfs = '{0, 7, 64, 512, 1023};
    progress($sformatf("loading %0d routes, then %0d timed updates", table_size, measured));

    // Load the table without lookups, to save time
    while (env.model.routes_v4 + env.model.routes_v6 < table_size) begin
      throttle(8);
      insert_new();
      if (env.last_command() % 500 == 0) begin
        env.wait_quiet();
        trim();
        progress($sformatf("loading: %0d routes", env.model.routes_v4 + env.model.routes_v6));
      end
    end
    quiet_point();
    progress($sformatf(
             "table holds %0d IPv4 and %0d IPv6 routes, POOL_FREE%s",
             env.model.routes_v4,
             env.model.routes_v6,
             pool_text()
             ));

    // Timed inserts, replaces and deletes, one command queued behind the running one
    traffic(vrfs);
    env.cycles(200);
    ready_before = env.key_monitor.ready_cycles;
    keys_before = env.scoreboard.accepted_keys;
    first = env.last_command() + 1;
    for (int i = 1; i <= measured; i++) begin
      int pick = $urandom_range(2);
      throttle(2);
      env.model.live_routes(live);
      if (pick == 0) insert_new();
      else delete_or_replace(live, pick == 1);
      if (i % 300 == 0) begin
        env.wait_quiet();
        trim();
        progress($sformatf("%0d timed updates, %0d errors", i, env.errors()));
      end
    end
    env.wait_quiet();
    last = env.last_command();
    ready_during = env.key_monitor.ready_cycles - ready_before;
    keys_during = env.scoreboard.accepted_keys - keys_before;

    // Mean, maximum and spread
    for (int index = first; index <= last; index++) begin
      int time_taken = env.update_time(index);
      if (!env.scoreboard.commands[index-1].is_route()) continue;
      count++;
      sum += time_taken;
      if (time_taken > longest) begin
        longest = time_taken;
        longest_index = index;
      end
      if (time_taken < 100) spread[0]++;
      else if (time_taken < 200) spread[1]++;
      else if (time_taken < 400) spread[2]++;
      else if (time_taken < 1000) spread[3]++;
      else spread[4]++;
    end
    mean = (count > 0) ? int'(sum / count) : 0;
    progress($sformatf(
             "keys accepted in %0d of %0d ready cycles during the timed updates",
             keys_during,
             ready_during
             ));
    progress($sformatf(
             "%0d route updates: mean %0d cycles, max %0d cycles (%s)",
             count,
             mean,
             longest,
             (longest_index > 0) ? env.scoreboard.commands[longest_index-1].describe() : "none"
             ));
    progress($sformatf(
             "spread: %0d under 100, %0d under 200, %0d under 400, %0d under 1000, %0d above",
             spread[0],
             spread[1],
             spread[2],
             spread[3],
             spread[4]
             ));
    check(count > 0, "no route update timed");
    check(keys_during >= ready_during - 16, $sformatf(
          "lookup load: %0d keys in %0d ready cycles", keys_during, ready_during));
    check(mean <= mean_limit, $sformatf("mean update time %0d cycles over %0d", mean, mean_limit));
    check(longest <= max_limit, $sformatf("update took %0d cycles, over %0d", longest, max_limit));
    finish();
  endtask
endclass

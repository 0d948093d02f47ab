// Line-rate test

class fhd_test_linerate extends fhd_test_base;
  int lookup_count = 200000;
  int route_count_v4 = 1200;
  int route_count_v6 = 400;
  int host_count = 300;
  int rule_count = 600;
  int vrfs[$];

  function new(string name = "linerate");
    super.new(name);
  endfunction

  // Keep a few commands in flight while loading
  task throttle();
    while (env.scoreboard.commands.size() - env.scoreboard.completed >= 16) env.cycles(1);
  endtask

  // Clustered routes, each one extends a recent route or starts a new cluster
  task load_routes(bit v6, int count);
    route_entry recent[$];
    for (int i = 0; i < count; i++) begin
      route_entry route;
      bit [127:0] addr = fhd_key_gen::random_addr();
      int length;
      route_entry base;
      if (recent.size() > 0) base = recent[$urandom_range(recent.size()-1)];
      if (recent.size() > 0 && $urandom_range(
              3
          ) != 0 && base.length < (v6 ? MaxLenV6 - 8 : MaxLenV4 - 4)) begin
        int room = (v6 ? MaxLenV6 : MaxLenV4) - base.length;
        route.vrf = base.vrf;
        length = base.length + 1 + $urandom_range(room - 1);
        addr = (addr & ~fhd_model::prefix_mask(v6, base.length)) | base.prefix;
      end else begin
        route.vrf = 10'(vrfs[$urandom_range(vrfs.size()-1)]);
        length = v6 ? 16 + $urandom_range(32) : 8 + $urandom_range(12);
      end
      if (length > (v6 ? MaxLenV6 : MaxLenV4)) length = v6 ? MaxLenV6 : MaxLenV4;
      route.v6 = v6;
      route.length = length;
      route.prefix = fhd_model::family_addr(v6, addr) & fhd_model::prefix_mask(v6, length);
      recent.push_back(route);
      if (recent.size() > 32) void'(recent.pop_front());
      throttle();
      env.route_insert(route.vrf, v6, addr, length, $urandom_range((1 << 20) - 1));
    end
  endtask

  task load_hosts(int count);
    route_entry live[$];
    env.model.live_routes(live);
    for (int i = 0; i < count; i++) begin
      bit [127:0] addr = fhd_key_gen::random_addr();
      int vrf = vrfs[$urandom_range(vrfs.size()-1)];
      route_entry base;
      if (live.size() > 0) base = live[$urandom_range(live.size()-1)];
      if (live.size() > 0 && base.v6) begin
        vrf  = base.vrf;
        addr = (addr & ~fhd_model::prefix_mask(1'b1, base.length)) | base.prefix;
      end
      throttle();
      env.host_insert(vrf, addr, $urandom_range((1 << 20) - 1));
    end
  endtask

  // Tuple 0 is IPv6 and claims tuple 1, tuples 2 to 7 are IPv4
  task load_acl(int count);
    for (int t = 0; t < TupleCount; t++) begin
      acl_mask m = '{default: 0};
      if (t == 1) continue;
      m.vrf = '1;
      m.proto = (t % 2 == 0) ? 8'hff : 8'h00;
      m.dport = (t >= 4) ? 16'hffff : 16'h0000;
      m.sport = (t == 7) ? 16'hff00 : 16'h0000;
      m.dscp = (t == 6) ? 6'h3f : 6'h00;
      m.src = (t == 0) ? fhd_model::prefix_mask(1'b1, 48) : fhd_model::prefix_mask(1'b0, 8 + 4 * t);
      m.dst = (t == 0) ? fhd_model::prefix_mask(1'b1, 64) : fhd_model::prefix_mask(1'b0, 24);
      env.tuple_mask(t, 1'b1, t == 0, m, StatusOk);
    end
    for (int i = 0; i < RangeCount; i++) begin
      int low = $urandom_range(1023);
      env.range_write(i, 1'(i % 2), low, low + $urandom_range(1000));
    end
    for (int i = 0; i < count; i++) begin
      acl_rule r = '{default: 0};
      r.tuple = (i % 7 == 0) ? 0 : 1 + i % 7;
      r.v6 = r.tuple == 0;
      r.vrf = 10'(vrfs[$urandom_range(vrfs.size()-1)]);
      r.src = fhd_key_gen::random_addr();
      r.dst = fhd_key_gen::random_addr();
      r.proto = 8'(6 + 11 * $urandom_range(1));
      r.sport = fhd_key_gen::random_port();
      r.dport = fhd_key_gen::random_port();
      r.dscp = 6'($urandom_range(3));
      if ($urandom_range(3) == 0) begin
        r.range0_used  = 1'b1;
        r.range0_index = 6'($urandom());
      end
      r.rule_id = 14'(i + 1);
      r.rule_priority = 16'($urandom_range(31));
      r.action = 8'($urandom());
      throttle();
      env.acl_insert(r);
    end
  endtask

  task run();
    longint start_cycle;
    longint start_keys;
    longint start_ready;
    longint window;
    longint keys;
    longint ready;
    longint next_report = 20000;
    real rate;
    void'($value$plusargs("lookups=%d", lookup_count));
    void'($value$plusargs("routes_v4=%d", route_count_v4));
    void'($value$plusargs("routes_v6=%d", route_count_v6));
    void'($value$plusargs("hosts=%d", host_count));
    void'($value$plusargs("rules=%d", rule_count));
    vrfs = '{0, 1, 2, 3, 100, 511, 512, 1023};
    env.key_generator.vrfs = vrfs;

    // Load the tables
    progress($sformatf(
             "loading %0d IPv4 and %0d IPv6 routes, %0d host routes, %0d rules",
             route_count_v4,
             route_count_v6,
             host_count,
             rule_count
             ));
    load_acl(rule_count);
    load_routes(1'b0, route_count_v4);
    load_routes(1'b1, route_count_v6);
    env.wait_quiet();
    load_hosts(host_count);
    env.wait_quiet();
    progress($sformatf(
             "loaded %0d IPv4 and %0d IPv6 routes, %0d host routes, %0d rules",
             env.model.routes_v4,
             env.model.routes_v6,
             env.model.host_routes,
             env.model.acl_rules
             ));

    // Offer a key in every cycle
    env.start_traffic();
    env.cycles(100);
    start_cycle = env.sys.cycle;
    start_keys  = env.scoreboard.accepted_keys;
    start_ready = env.key_monitor.ready_cycles;
    while (env.scoreboard.accepted_keys - start_keys < lookup_count) begin
      env.cycles(100);
      if (env.scoreboard.accepted_keys - start_keys >= next_report) begin
        progress($sformatf(
                 "%0d lookups, %0d errors", env.scoreboard.accepted_keys - start_keys, env.errors()
                 ));
        next_report += 20000;
      end
    end
    window = env.sys.cycle - start_cycle;
    keys   = env.scoreboard.accepted_keys - start_keys;
    ready  = env.key_monitor.ready_cycles - start_ready;
    env.stop_traffic();
    env.wait_quiet();

    // Rate and latency
    rate = real'(keys) / real'(window);
    progress($sformatf(
             "%0d keys in %0d cycles, %0.4f per cycle, %0.1f Mpps at 360 MHz",
             keys,
             window,
             rate,
             rate * 360.0
             ));
    progress(
        $sformatf(
        "latency min %0d, max %0d cycles", env.scoreboard.latency_min, env.scoreboard.latency_max));
    env.scoreboard.check(keys == ready, $sformatf(
                         "%0d keys accepted in %0d ready cycles", keys, ready));
    env.scoreboard.check(keys * ReadyPeriod >= (window - ReadyPeriod) * (ReadyPeriod - 1),
                         $sformatf("rate %0.4f keys per cycle is below five in six", rate));
    env.check_counters();
  endtask
endclass

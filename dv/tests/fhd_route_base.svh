// Route test base

class fhd_route_base extends fhd_test_base;
  bit [7:0] next_tag;
  int scanned;
  int no_space_count;
  int fragmented_count;
  int no_space_index[$];
  bit strict_no_space = 1'b1;
  int pool_checks;
  int free_words[PoolCount];

  // Keys kept queued by the flood process
  key_item flood_keys[$];
  bit flooding;
  bit flood_running;

  function new(string name);
    super.new(name);
  endfunction

  // Keep the model history that the NO_SPACE scan reads
  virtual function void attach(fhd_env env);
    super.attach(env);
    env.scoreboard.history_from = 0;
  endfunction

  function void check(bit condition, string message);
    env.scoreboard.check(condition, $sformatf("%s: %s", name, message));
  endfunction

  // Key builders, random in every field the route lookup ignores
  function key_item make_key(int vrf, bit v6, bit [127:0] dst);
    key_item k;
    k.tag = next_tag++;
    k.vrf = 10'(vrf);
    k.v6  = v6;
    k.src = fhd_key_gen::random_addr();
    k.dst = fhd_key_gen::random_addr();
    if (v6) k.dst = dst;
    else k.dst[31:0] = dst[31:0];
    k.proto = 8'($urandom());
    k.sport = 16'($urandom());
    k.dport = 16'($urandom());
    k.dscp  = 6'($urandom());
    return k;
  endfunction

  // Random bits below the prefix, which the block must ignore
  static function bit [127:0] with_junk(bit v6, bit [127:0] addr, int length);
    bit [127:0] keep = fhd_model::prefix_mask(v6, length);
    bit [127:0] junk = fhd_key_gen::random_addr();
    if (!v6) keep[127:32] = '0;
    return (addr & keep) | (junk & ~keep);
  endfunction

  // Random address inside a prefix
  static function bit [127:0] address_in(bit v6, bit [127:0] prefix, int length);
    bit [127:0] addr = with_junk(v6, prefix, length);
    if (!v6) addr[127:32] = '0;
    return addr;
  endfunction

  // Traffic biased to live routes of a few VRFs
  task traffic(int vrfs[$]);
    env.key_generator.route_weight = 85;
    env.key_generator.host_weight = 0;
    env.key_generator.rule_weight = 0;
    env.key_generator.vrfs = vrfs;
    env.start_traffic(0);
  endtask

  // Keep a few keys queued from a list, so one is offered in every ready cycle
  task start_flood(key_item keys[$]);
    flood_keys = keys;
    flooding   = 1'b1;
    if (flood_running) return;
    flood_running = 1'b1;
    fork
      begin
        while (flooding) begin
          while (env.key_driver.queued.size() < 8) begin
            key_item k = flood_keys[$urandom_range(flood_keys.size()-1)];
            k.tag = next_tag++;
            k.src = fhd_key_gen::random_addr();
            if (!k.v6) k.dst[127:32] = 96'(fhd_key_gen::random_addr());
            env.lookup(k);
          end
          @(posedge env.sys.clk);
        end
        flood_running = 1'b0;
      end
    join_none
  endtask

  task stop_flood();
    flooding = 1'b0;
    while (flood_running || env.key_driver.queued.size() > 0) @(posedge env.sys.clk);
  endtask

  // Wait for every queued command, whatever the key queue holds
  task wait_commands(int limit = 200000);
    longint started = env.sys.cycle;
    while ((env.cmd_driver.busy() || env.scoreboard.completed < env.scoreboard.commands.size()) &&
           env.sys.cycle - started < limit)
      @(posedge env.sys.clk);
    check(env.scoreboard.completed == env.scoreboard.commands.size(), $sformatf(
          "%0d of %0d commands completed after %0d cycles",
          env.scoreboard.completed,
          env.scoreboard.commands.size(),
          limit
          ));
  endtask

  // Hold the number of commands in flight
  task throttle(int outstanding);
    while (env.scoreboard.commands.size() - env.scoreboard.completed >= outstanding)
      @(posedge env.sys.clk);
  endtask

  // Queue one route command and wait for its completion
  task route_one(bit [7:0] opcode, int vrf, bit v6, bit [127:0] addr, int length, int next_hop,
                 int expect_status = StatusAny);
    case (opcode)
      OpRouteInsert: env.route_insert(vrf, v6, addr, length, next_hop, expect_status);
      OpRouteReplace: env.route_replace(vrf, v6, addr, length, next_hop, expect_status);
      default: env.route_delete(vrf, v6, addr, length, expect_status);
    endcase
    wait_commands();
  endtask

  // A NO_SPACE is accepted only where the insert does not fit the pools it needs
  function void scan_no_space();
    while (scanned < env.scoreboard.completed) begin
      fhd_command c = env.scoreboard.commands[scanned];
      string detail;
      scanned++;
      if (c.opcode != OpRouteInsert || !c.well_formed()) continue;
      if (c.expected_status == StatusBadRow) continue;
      if (c.prefix_length > (c.v6 ? MaxLenV6 : MaxLenV4)) continue;
      if (env.model.changed[scanned]) continue;
      if (env.model.route_present(c.v6, c.vrf, c.prefix_length, c.addr, scanned - 1)) continue;
      no_space_count++;
      no_space_index.push_back(scanned);

      // Free words split over other classes may be refused, where the test allows it
      if (env.model.insert_fits(scanned - 1, c, detail)) begin
        if (strict_no_space)
          env.scoreboard.fail($sformatf(
                              "%s: NO_SPACE below capacity for %s:%s", name, c.describe(), detail));
        else progress($sformatf("NO_SPACE with enough free words for %s:%s", c.describe(), detail));
        fragmented_count++;
      end else begin
        env.scoreboard.pass();
        progress($sformatf("NO_SPACE for %s:%s", c.describe(), detail));
      end
    end
    env.scoreboard.history_from = scanned;
  endfunction

  // Quiet point: pools after release, occupancy, NO_SPACE causes, then trim the model
  task quiet_point(bit pools = 1'b1);
    env.wait_released();
    scan_no_space();
    if (pools) begin
      env.check_pools(free_words);
      pool_checks++;
    end
    env.check_route_counts();
    trim();
  endtask

  // Drop dead routes from the model once every NO_SPACE before them is judged
  function void trim();
    scan_no_space();
    env.model.prune_routes(env.oldest_needed_version());
  endfunction

  function string pool_text();
    string text = "";
    for (int p = 0; p < PoolCount; p++) text = {text, $sformatf(" %0d", free_words[p])};
    return text;
  endfunction

  // Stop traffic, drain every result and compare the counters
  task finish();
    stop_flood();
    env.stop_traffic();
    env.wait_quiet();
    quiet_point();
    env.check_counters();
    progress($sformatf(
             "%0d IPv4 and %0d IPv6 routes, %0d pool checks, %0d NO_SPACE (%0d with enough free words), POOL_FREE%s",
             env.model.routes_v4,
             env.model.routes_v6,
             pool_checks,
             no_space_count,
             fragmented_count,
             pool_text()
             ));
  endtask
endclass

// ACL and host command order under full lookup load

class fhd_test_acl_host_order extends fhd_cuckoo_base;
  int command_count = 600;
  int vrf = 5;
  int prefixes = 16;
  acl_rule rules[$];
  bit [127:0] hosts[$];
  int route_hop[2][$];
  int pairs_acl;
  int pairs_host;

  function new(string name = "acl_host_order");
    super.new(name);
  endfunction

  // Name the covering prefixes
  static function bit [127:0] prefix_addr(bit v6, int index);
    if (v6) return {32'h2001_0db8, 16'h0005, 16'(index), 64'h0};
    return {96'h0, 8'd10, 8'd5, 8'(index), 8'h0};
  endfunction

  function acl_rule order_rule(bit v6, int index);
    acl_rule r = random_rule(v6 ? 2 : 0, v6);
    bit [127:0] low = fhd_key_gen::random_addr();
    r.vrf   = 10'(vrf);
    r.proto = 8'(6 + 11 * $urandom_range(1));
    if (v6) r.dst = prefix_addr(1'b1, index) | {64'h0, low[63:0]};
    else r.dst = prefix_addr(1'b0, index) | {120'h0, low[7:0]};
    r.dport = ($urandom_range(3) == 0) ? 16'd443 : 16'($urandom());
    r.sport = ($urandom_range(3) == 0) ? 16'd53 : 16'($urandom());
    return r;
  endfunction

  function bit [127:0] host_addr(int index);
    bit [127:0] low = fhd_key_gen::random_addr();
    return prefix_addr(1'b1, index) | {64'h0, low[63:0]};
  endfunction

  task replace_route(bit v6, int index);
    route_hop[v6][index]++;
    env.route_replace(vrf, v6, prefix_addr(v6, index), v6 ? 64 : 24, {
                      v6, 3'h0, 8'(index), 8'(route_hop[v6][index])}, StatusOk);
  endtask

  task run();
    acl_mask m4 = '{default: 0};
    acl_mask m6 = '{default: 0};
    fhd_cuckoo_key_gen generator = new(env.model, 11);
    int counts[8];
    void'($value$plusargs("commands=%d", command_count));
    watch();

    // Configure tuples and routes
    m4.vrf   = '1;
    m4.proto = '1;
    m4.dst   = {96'h0, 32'hffff_ff00};
    m4.dport = '1;
    m6.vrf   = '1;
    m6.proto = '1;
    m6.dst   = fhd_model::prefix_mask(1'b1, 64);
    m6.sport = '1;
    env.tuple_mask(0, 1'b1, 1'b0, m4, StatusOk);
    env.tuple_mask(2, 1'b1, 1'b1, m6, StatusOk);
    for (int i = 0; i < prefixes; i++) begin
      for (int v6 = 0; v6 < 2; v6++) begin
        route_hop[v6].push_back(0);
        env.route_insert(vrf, 1'(v6), prefix_addr(1'(v6), i), v6 ? 64 : 24, {
                         1'(v6), 3'h0, 8'(i), 8'h0}, StatusOk);
      end
    end
    settle();
    progress($sformatf("%0d IPv4 and %0d IPv6 covering routes", prefixes, prefixes));

    // Send commands under full lookup load
    generator.route_weight = 20;
    generator.host_weight = 30;
    generator.rule_weight = 40;
    generator.hot_weight = 30;
    generator.vrfs = '{vrf};
    env.set_cpl_backpressure(15);
    env.start_traffic(0, generator);
    for (int n = 0; n < command_count; n++) begin
      int pick = $urandom_range(99);
      int index = $urandom_range(prefixes - 1);
      bit v6 = 1'($urandom_range(1));
      throttle(6);
      if (pick < 22) begin
        acl_rule r = order_rule(v6, index);
        env.acl_insert(r);
        rules.push_back(r);
        counts[0]++;
      end else if (pick < 36 && rules.size() > 0) begin
        int victim = $urandom_range(rules.size() - 1);
        env.acl_delete(rules[victim]);
        rules.delete(victim);
        counts[1]++;
      end else if (pick < 50) begin
        hosts.push_back(host_addr(index));
        env.host_insert(vrf, hosts[$], 'h8_0000 + n);
        counts[2]++;
      end else if (pick < 60 && hosts.size() > 0) begin
        env.host_replace(vrf, hosts[$urandom_range(hosts.size()-1)], 'h9_0000 + n);
        counts[3]++;
      end else if (pick < 70 && hosts.size() > 0) begin
        int victim = $urandom_range(hosts.size() - 1);
        env.host_delete(vrf, hosts[victim]);
        hosts.delete(victim);
        counts[4]++;
      end else if (pick < 85) begin
        acl_rule r = order_rule(v6, index);

        // Pair a rule with its route
        env.acl_insert(r);
        replace_route(v6, index);
        rules.push_back(r);
        generator.hot = '{r};
        pairs_acl++;
      end else begin
        bit [127:0] addr = host_addr(index);
        host_entry entry;

        // Pair a host route with its /64
        env.host_insert(vrf, addr, 'ha_0000 + n);
        replace_route(1'b1, index);
        hosts.push_back(addr);
        entry.vrf = 10'(vrf);
        entry.addr = addr;
        generator.hot_hosts = '{entry};
        pairs_host++;
      end
      if ((n + 1) % 100 == 0)
        progress($sformatf(
                 "%0d commands, %0d rules, %0d host routes, %0d results checked",
                 n + 1,
                 env.model.acl_rules,
                 env.model.host_routes,
                 env.scoreboard.results_checked
                 ));
    end
    env.wait_quiet();
    env.cycles(2000);
    env.stop_traffic();
    settle();
    progress($sformatf(
             "ACL insert %0d, delete %0d, host insert %0d, replace %0d, delete %0d, ACL insert then route replace %0d, host insert then route replace %0d",
             counts[0],
             counts[1],
             counts[2],
             counts[3],
             counts[4],
             pairs_acl,
             pairs_host
             ));
    progress($sformatf("%0d lookups aimed at the pairs", generator.hot_draws));
    env.check_counters();
  endtask
endclass

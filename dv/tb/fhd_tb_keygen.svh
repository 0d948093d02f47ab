// Key generator

class fhd_key_gen;
  fhd_model model;

  // Draw weights in percent: route, host, rule, the rest random
  int route_weight = 35;
  int host_weight = 15;
  int rule_weight = 30;

  // VRFs drawn by random keys
  int vrfs[$];

  // Snapshot of live entries, refreshed when the model moves on
  route_entry routes[$];
  host_entry hosts[$];
  acl_rule rules[$];
  int snapshot_version = -1;
  int draws;
  fhd_random random;

  function new(fhd_model model, int seed);
    this.model = model;
    random = new(seed, 5);
  endfunction

  // Test-thread helpers, on $urandom
  static function bit [127:0] random_addr();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  static function bit [15:0] random_port();
    case ($urandom_range(
        3
    ))
      0: return 16'($urandom_range(1023));
      1: return 16'hffff - 16'($urandom_range(3));
      default: return 16'($urandom());
    endcase
  endfunction

  // Key-driver helpers, on the generator's own stream
  function bit [127:0] draw_addr();
    return {random.word(), random.word(), random.word(), random.word()};
  endfunction

  function bit [15:0] draw_port();
    case (random.range(
        3
    ))
      0: return 16'(random.range(1023));
      1: return 16'hffff - 16'(random.range(3));
      default: return 16'(random.word());
    endcase
  endfunction

  function void refresh();
    if (snapshot_version == model.version && draws % 512 != 0) return;
    snapshot_version = model.version;
    model.live_routes(routes);
    model.live_hosts(hosts);
    model.live_rules(rules);
  endfunction

  function bit [9:0] random_vrf();
    if (vrfs.size() > 0 && random.range(9) != 0) return 10'(vrfs[random.range(vrfs.size()-1)]);
    return 10'(random.word());
  endfunction

  // Random key with fields of no special meaning
  virtual function key_item random_key();
    key_item k;
    k.vrf = random_vrf();
    k.v6 = 1'(random.range(1));
    k.src = draw_addr();
    k.dst = draw_addr();
    k.proto = (random.range(1) == 1) ? 8'(6 + 11 * random.range(1)) : 8'(random.word());
    k.sport = draw_port();
    k.dport = draw_port();
    k.dscp = 6'(random.word());
    return k;
  endfunction

  // Address at or just outside a route boundary
  virtual function key_item route_key(route_entry route);
    key_item k = random_key();
    bit [127:0] low_mask = ~fhd_model::prefix_mask(route.v6, route.length);
    bit [127:0] addr = route.prefix;
    if (!route.v6) low_mask[127:32] = '0;
    case (random.range(
        5
    ))
      0: addr = route.prefix;
      1: addr = route.prefix | low_mask;
      2: addr = route.prefix - 1;
      3: addr = (route.prefix | low_mask) + 1;
      default: addr = route.prefix | (draw_addr() & low_mask);
    endcase
    k.vrf = route.vrf;
    k.v6 = route.v6;
    k.dst = route.v6 ? addr : draw_addr();
    k.dst[31:0] = addr[31:0];
    return k;
  endfunction

  // Host address, exact or one bit off
  virtual function key_item host_key(host_entry host);
    key_item k = random_key();
    k.vrf = host.vrf;
    k.v6  = 1'b1;
    k.dst = host.addr;
    if (random.range(4) == 0) begin
      int bit_index = random.range(127);
      k.dst[bit_index] = !k.dst[bit_index];
    end
    if (random.range(9) == 0) k.vrf ^= 10'(1 << random.range(9));
    return k;
  endfunction

  // Port on or next to a range checker bound
  function bit [15:0] near_bound(range_state state);
    case (random.range(
        5
    ))
      0: return state.low;
      1: return state.high;
      2: return state.low - 1;
      3: return state.high + 1;
      default:
      if (state.low <= state.high) return 16'(random.range(int'(state.high), int'(state.low)));
      else return draw_port();
    endcase
  endfunction

  // Key that agrees with a stored rule on every masked bit
  virtual function key_item rule_key(acl_rule rule);
    key_item k = random_key();
    tuple_state tuple = model.tuple_at(rule.tuple, model.version);
    acl_mask m = tuple.mask;
    k.v6 = rule.v6;
    k.vrf = (k.vrf & ~m.vrf) | rule.vrf;
    k.src = (k.src & ~m.src) | rule.src;
    k.dst = (k.dst & ~m.dst) | rule.dst;
    k.proto = (k.proto & ~m.proto) | rule.proto;
    k.sport = (k.sport & ~m.sport) | rule.sport;
    k.dport = (k.dport & ~m.dport) | rule.dport;
    k.dscp = (k.dscp & ~m.dscp) | rule.dscp;
    if (!rule.v6) begin
      k.src[127:32] = 96'(draw_addr());
      k.dst[127:32] = 96'(draw_addr());
    end
    if (rule.range0_used || rule.range1_used) begin
      int index = (rule.range0_used && (!rule.range1_used || random.range(
          1
      ) == 0)) ? int'(rule.range0_index) : int'(rule.range1_index);
      range_state state = model.range_at(index, model.version);
      if (state.dport) k.dport = near_bound(state);
      else k.sport = near_bound(state);
    end
    if (random.range(7) == 0) k.proto ^= 8'(1 << random.range(7));
    return k;
  endfunction

  virtual function key_item next();
    int pick;
    draws++;
    refresh();
    pick = random.range(99);
    if (pick < route_weight && routes.size() > 0)
      return route_key(routes[random.range(routes.size()-1)]);
    pick -= route_weight;
    if (pick >= 0 && pick < host_weight && hosts.size() > 0)
      return host_key(hosts[random.range(hosts.size()-1)]);
    pick -= host_weight;
    if (pick >= 0 && pick < rule_weight && rules.size() > 0)
      return rule_key(rules[random.range(rules.size()-1)]);
    return random_key();
  endfunction
endclass

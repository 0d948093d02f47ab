// Directed test base

typedef struct {
  bit [7:0]   tag;
  key_item    key;
  bit         check_route;
  bit         check_acl;
  result_item result;
} directed_expectation;

class fhd_directed_base extends fhd_test_base;
  directed_expectation        expected   [$];
  bit                  [63:0] completions[$];
  bit                  [ 7:0] next_tag;
  bit                         watching;
  key_item                    probes     [$];

  function new(string name);
    super.new(name);
  endfunction

  function void check(bit condition, string message);
    env.scoreboard.check(condition, $sformatf("%s: %s", name, message));
  endfunction

  // Compare one result with its hand-made expectation
  function void compare(directed_expectation e);
    result_item seen;
    bit route_ok;
    bit acl_ok;
    string where;
    seen.tag = env.res.res_tag;
    seen.route_hit = env.res.res_route_hit;
    seen.host_hit = env.res.res_host_hit;
    seen.next_hop = env.res.res_next_hop;
    seen.acl_hit = env.res.res_acl_hit;
    seen.action = env.res.res_acl_action;
    seen.rule_id = env.res.res_acl_rule;
    route_ok = seen.route_hit == e.result.route_hit && seen.host_hit == e.result.host_hit &&
        seen.next_hop == e.result.next_hop;
    acl_ok = seen.acl_hit == e.result.acl_hit && seen.rule_id == e.result.rule_id &&
        seen.action == e.result.action;
    where = $sformatf("key %s\n  seen     %s", key_string(e.key), result_string(seen));
    if (e.check_route)
      check(route_ok, $sformatf(
            "%s\n  expected route_hit %0d host_hit %0d next_hop %0d",
            where,
            e.result.route_hit,
            e.result.host_hit,
            e.result.next_hop
            ));
    if (e.check_acl)
      check(acl_ok, $sformatf(
            "%s\n  expected acl_hit %0d rule %0d action %0d",
            where,
            e.result.acl_hit,
            e.result.rule_id,
            e.result.action
            ));
  endfunction

  // Record completions and match results by tag
  task watch();
    if (watching) return;
    watching = 1'b1;
    fork
      forever begin
        @(posedge env.sys.clk);
        if (!env.sys.rst_n) continue;
        if (env.cpl.tvalid && env.cpl.tready) completions.push_back(env.cpl.tdata);
        if (env.res.res_valid && expected.size() > 0 && env.res.res_tag == expected[0].tag)
          compare(expected.pop_front());
      end
    join_none
  endtask

  // Key builders, with random content in every field the test leaves alone
  function key_item any_key(int vrf, bit v6);
    key_item k;
    k.tag = 0;
    k.vrf = 10'(vrf);
    k.v6 = v6;
    k.src = fhd_key_gen::random_addr();
    k.dst = fhd_key_gen::random_addr();
    k.proto = 8'($urandom());
    k.sport = 16'($urandom());
    k.dport = 16'($urandom());
    k.dscp = 6'($urandom());
    return k;
  endfunction

  function key_item v4_key(int vrf, bit [31:0] dst);
    key_item k = any_key(vrf, 1'b0);
    k.dst[31:0] = dst;
    return k;
  endfunction

  function key_item v6_key(int vrf, bit [127:0] dst);
    key_item k = any_key(vrf, 1'b1);
    k.dst = dst;
    return k;
  endfunction

  // Queue keys, checked by the scoreboard and optionally by hand
  task probe(key_item k);
    k.tag = next_tag++;
    env.lookup(k);
  endtask

  task expect_route(key_item k, bit hit, bit host, int next_hop);
    directed_expectation e;
    k.tag = next_tag++;
    e.tag = k.tag;
    e.key = k;
    e.check_route = 1'b1;
    e.check_acl = 1'b0;
    e.result = '{default: 0};
    e.result.route_hit = hit;
    e.result.host_hit = host;
    e.result.next_hop = 20'(next_hop);
    expected.push_back(e);
    env.lookup(k);
  endtask

  task expect_acl(key_item k, bit hit, int rule_id, int action);
    directed_expectation e;
    k.tag = next_tag++;
    e.tag = k.tag;
    e.key = k;
    e.check_route = 1'b0;
    e.check_acl = 1'b1;
    e.result = '{default: 0};
    e.result.acl_hit = hit;
    e.result.rule_id = 14'(rule_id);
    e.result.action = 8'(action);
    expected.push_back(e);
    env.lookup(k);
  endtask

  // Wait for every command and result, then account for missing results
  task settle();
    env.wait_quiet();
    env.cycles(4);
    check(expected.size() == 0, $sformatf("%0d expected results never seen", expected.size()));
    expected.delete();
  endtask

  // Settle, then compare the counters with the model
  task step(string text);
    progress(text);
    settle();
    env.check_counters();
  endtask

  // Look up every remembered key, then compare counters
  task after(string text);
    settle();
    foreach (probes[i]) probe(probes[i]);
    step(text);
  endtask

  // Fields of the last completion taken
  function bit last_stash();
    return (completions.size() > 0) ? completions[$][48] : 1'b0;
  endfunction

  function int last_moves();
    return (completions.size() > 0) ? int'(completions[$][54:49]) : 0;
  endfunction

  // Rule and mask builders, range index -1 for an unused reference
  static function acl_rule make_rule(int tuple, bit v6, int range0, int range1, int rule_id,
                                     int rule_priority);
    acl_rule r;
    r.tuple = tuple;
    r.v6 = v6;
    r.vrf = 10'($urandom());
    r.src = fhd_key_gen::random_addr();
    r.dst = fhd_key_gen::random_addr();
    r.proto = 8'($urandom());
    r.sport = 16'($urandom());
    r.dport = 16'($urandom());
    r.dscp = 6'($urandom());
    r.range0_used = range0 >= 0;
    r.range0_index = (range0 >= 0) ? 6'(range0) : 6'(0);
    r.range1_used = range1 >= 0;
    r.range1_index = (range1 >= 0) ? 6'(range1) : 6'(0);
    r.rule_id = 14'(rule_id);
    r.rule_priority = 16'(rule_priority);
    r.action = action_of(rule_id);
    return r;
  endfunction

  static function bit [7:0] action_of(int rule_id);
    return 8'(rule_id * 37 + 11);
  endfunction

  static function acl_mask no_mask();
    acl_mask m = '{default: 0};
    return m;
  endfunction

  // Key that carries a rule's fields, with other bits random
  function key_item rule_key(acl_rule r, int vrf = -1);
    key_item k = any_key((vrf >= 0) ? vrf : r.vrf, r.v6);
    k.src   = r.src;
    k.dst   = r.dst;
    k.proto = r.proto;
    k.sport = r.sport;
    k.dport = r.dport;
    k.dscp  = r.dscp;
    return k;
  endfunction

  // Random bits below the prefix, which the block must ignore
  static function bit [127:0] with_junk(bit v6, bit [127:0] addr, int length);
    bit [127:0] junk = fhd_key_gen::random_addr();
    bit [127:0] keep = fhd_model::prefix_mask(v6, length);
    if (!v6) keep[127:32] = '0;
    return (addr & keep) | (junk & ~keep);
  endfunction

  // First and last address of a prefix
  static function bit [127:0] first_addr(bit v6, bit [127:0] addr, int length);
    return addr & fhd_model::prefix_mask(v6, length);
  endfunction

  static function bit [127:0] last_addr(bit v6, bit [127:0] addr, int length);
    bit [127:0] ones = v6 ? '1 : {96'h0, 32'hffff_ffff};
    bit [127:0] keep = fhd_model::prefix_mask(v6, length);
    return (addr & keep) | (ones & ~keep);
  endfunction

  // Number of leading bits two addresses share
  static function int common_length(bit v6, bit [127:0] a, bit [127:0] b);
    int width = v6 ? 128 : 32;
    for (int i = 0; i < width; i++) if (a[width-1-i] != b[width-1-i]) return i;
    return width;
  endfunction
endclass

// ACL range and tuple tests

class fhd_test_acl_ranges extends fhd_directed_base;
  int range_field[RangeCount];
  int range_low[RangeCount];
  int range_high[RangeCount];
  int ports[$];

  function new(string name = "acl_ranges");
    super.new(name);
  endfunction

  task set_range(int index, bit dport, int low, int high);
    range_field[index] = dport;
    range_low[index]   = low;
    range_high[index]  = high;
    env.range_write(index, dport, low, high, StatusOk);
  endtask

  function bit hits(int index, int sport, int dport);
    int port = range_field[index] ? dport : sport;
    return range_low[index] <= port && port <= range_high[index];
  endfunction

  // Winner among the IPv4 rules of tuple 0, by protocol
  function void tuple0_winner(int proto, int sport, int dport, output bit hit, output int id);
    hit = 1'b1;
    id  = 0;
    case (proto)
      1: id = hits(0, sport, dport) ? 101 : 0;
      2: id = hits(1, sport, dport) ? 102 : 0;
      3: id = hits(2, sport, dport) ? 103 : 0;
      4: id = (hits(3, sport, dport) && hits(4, sport, dport)) ? 104 : 0;
      5: id = (hits(5, sport, dport) && hits(7, sport, dport)) ? 105 : 0;
      6: id = (hits(1, sport, dport) && hits(0, sport, dport)) ? 106 : 0;
      7: id = hits(1, sport, dport) ? 108 : 107;
      8: id = hits(1, sport, dport) ? 10 : 20;
      default: id = 0;
    endcase
    if (id == 0) hit = 1'b0;
  endfunction

  // Winner among the eight rules of tuple 6, priority rises with the rule ID
  function int tuple6_winner(int sport, int dport);
    bit c10 = hits(10, sport, dport);
    bit c11 = hits(11, sport, dport);
    bit c12 = hits(12, sport, dport);
    bit c13 = hits(13, sport, dport);
    if (c12 && c13) return 408;
    if (c13) return 407;
    if (c12) return 406;
    if (c10 && c11) return 405;
    if (c11) return 403;
    if (c10) return 402;
    return 401;
  endfunction

  task check_tuple0();
    foreach (ports[i]) begin
      for (int proto = 1; proto <= 8; proto++) begin
        for (int field = 0; field < 2; field++) begin
          key_item k = any_key($urandom_range(1023), 1'b0);
          bit hit;
          int id;
          k.proto = 8'(proto);
          if (field == 0) begin
            k.sport = 16'(ports[i]);
            k.dport = 16'(ports[$urandom_range(ports.size()-1)]);
          end else begin
            k.dport = 16'(ports[i]);
            k.sport = 16'(ports[$urandom_range(ports.size()-1)]);
          end
          tuple0_winner(proto, k.sport, k.dport, hit, id);
          expect_acl(k, hit, id, hit ? action_of(id) : 0);
        end
      end
    end
  endtask

  task check_tuple6();
    int sports[$] = '{99, 100, 101, 149, 150, 151, 152, 199, 200, 201};
    int dports[$] = '{299, 300, 301, 349, 350, 351, 399, 400, 401};
    foreach (sports[i]) begin
      foreach (dports[j]) begin
        key_item k = any_key(77, 1'b0);
        int id = tuple6_winner(sports[i], dports[j]);
        k.proto = 50;
        k.sport = 16'(sports[i]);
        k.dport = 16'(dports[j]);
        expect_acl(k, 1'b1, id, action_of(id));
        k.vrf = 78;
        expect_acl(k, 1'b0, 0, 0);
      end
    end
  endtask

  task run();
    acl_mask m;
    acl_rule r;
    watch();
    ports = '{
        0,
        1,
        9,
        10,
        11,
        52,
        53,
        54,
        79,
        80,
        81,
        99,
        100,
        101,
        149,
        150,
        151,
        199,
        200,
        201,
        299,
        300,
        301,
        349,
        350,
        351,
        399,
        400,
        401,
        999,
        1000,
        1001,
        1023,
        1024,
        1025,
        1999,
        2000,
        2001,
        3999,
        4000,
        4001,
        4999,
        5000,
        5001,
        49150,
        49151,
        49152,
        65499,
        65500,
        65501,
        65534,
        65535
    };

    // Range checkers
    progress("range checkers");
    set_range(0, 1'b0, 1000, 2000);
    set_range(1, 1'b1, 80, 80);
    set_range(2, 1'b1, 5000, 4000);
    set_range(3, 1'b0, 0, 10);
    set_range(4, 1'b1, 65500, 65535);
    set_range(5, 1'b0, 0, 65535);
    set_range(7, 1'b0, 65535, 65535);
    set_range(8, 1'b1, 1024, 49151);
    set_range(9, 1'b0, 53, 53);
    set_range(10, 1'b0, 100, 200);
    set_range(11, 1'b1, 300, 400);
    set_range(12, 1'b0, 150, 150);
    set_range(13, 1'b1, 350, 350);
    set_range(63, 1'b1, 0, 0);

    // Tuple 0 compares the protocol only, the upper address mask bits are ignored
    progress("IPv4 rules on protocol and ranges in tuple 0");
    m = no_mask();
    m.proto = '1;
    m.src = {96'hffff_ffff_ffff_ffff_ffff_ffff, 32'h0};
    m.dst = {96'hffff_ffff_ffff_ffff_ffff_ffff, 32'h0};
    env.tuple_mask(0, 1'b1, 1'b0, m, StatusOk);
    r = make_rule(0, 1'b0, 0, -1, 101, 10);
    r.proto = 1;
    env.acl_insert(r, StatusOk);
    r = make_rule(0, 1'b0, -1, 1, 102, 10);
    r.proto = 2;
    env.acl_insert(r, StatusOk);
    r = make_rule(0, 1'b0, 2, -1, 103, 10);
    r.proto = 3;
    env.acl_insert(r, StatusOk);
    r = make_rule(0, 1'b0, 3, 4, 104, 10);
    r.proto = 4;
    env.acl_insert(r, StatusOk);
    r = make_rule(0, 1'b0, 5, 7, 105, 10);
    r.proto = 5;
    env.acl_insert(r, StatusOk);
    r = make_rule(0, 1'b0, 1, 0, 106, 10);
    r.proto = 6;
    env.acl_insert(r, StatusOk);
    r = make_rule(0, 1'b0, -1, -1, 107, 10);
    r.proto = 7;
    env.acl_insert(r, StatusOk);
    r = make_rule(0, 1'b0, 1, -1, 108, 20);
    r.proto = 7;
    env.acl_insert(r, StatusOk);

    // Equal priorities, lower rule ID wins
    r = make_rule(0, 1'b0, -1, -1, 20, 50);
    r.proto = 8;
    env.acl_insert(r, StatusOk);
    r = make_rule(0, 1'b0, 1, -1, 10, 50);
    r.proto = 8;
    env.acl_insert(r, StatusOk);
    r = make_rule(0, 1'b0, 0, -1, 30, 50);
    r.proto = 8;
    env.acl_insert(r, StatusOk);
    r = make_rule(0, 1'b0, 63, -1, 5, 49);
    r.proto = 8;
    env.acl_insert(r, StatusOk);
    settle();
    check_tuple0();
    step("tuple 0 checked at every range endpoint");

    // IPv6 tuple 2 on protocol and the upper destination half
    progress("IPv6 rules with two ranges in tuple 2");
    m = no_mask();
    m.proto = '1;
    m.dst = {64'hffff_ffff_ffff_ffff, 64'h0};
    env.tuple_mask(2, 1'b1, 1'b1, m, StatusOk);
    r = make_rule(2, 1'b1, 8, 9, 201, 5);
    r.proto = 6;
    r.dst = {64'h2001_0db8_0001_0000, 64'($urandom())};
    env.acl_insert(r, StatusOk);
    r = make_rule(2, 1'b1, -1, -1, 202, 1);
    r.proto = 6;
    r.dst = {64'h2001_0db8_0001_0000, 64'($urandom())};
    env.acl_insert(r, StatusOk);
    settle();
    foreach (ports[i]) begin
      key_item k = any_key($urandom_range(1023), 1'b1);
      bit both;
      k.proto = 6;
      k.dst = {64'h2001_0db8_0001_0000, 64'($urandom())};
      k.dport = 16'(ports[i]);
      k.sport = ($urandom_range(1) == 0) ? 16'd53 : 16'(ports[$urandom_range(ports.size()-1)]);
      both = hits(8, k.sport, k.dport) && hits(9, k.sport, k.dport);
      expect_acl(k, 1'b1, both ? 201 : 202, action_of(both ? 201 : 202));
      k.sport = 16'(ports[i]);
      k.dport = 16'(ports[$urandom_range(ports.size()-1)]);
      both = hits(8, k.sport, k.dport) && hits(9, k.sport, k.dport);
      expect_acl(k, 1'b1, both ? 201 : 202, action_of(both ? 201 : 202));
      k.dst[64] = ~k.dst[64];
      expect_acl(k, 1'b0, 0, 0);
      k.dst[64] = ~k.dst[64];
      k.v6 = 1'b0;
      begin
        bit hit;
        int id;
        tuple0_winner(6, k.sport, k.dport, hit, id);
        expect_acl(k, hit, id, hit ? action_of(id) : 0);
      end
    end
    step("tuple 2 checked");

    // Family isolation on rules that look at protocol and port only
    progress("IPv4 and IPv6 rules on protocol and port only");
    m = no_mask();
    m.proto = '1;
    m.dport = '1;
    env.tuple_mask(1, 1'b1, 1'b0, m, StatusOk);
    r = make_rule(1, 1'b0, -1, -1, 301, 7);
    r.proto = 17;
    r.dport = 4789;
    env.acl_insert(r, StatusOk);
    m = no_mask();
    m.proto = '1;
    m.sport = '1;
    env.tuple_mask(4, 1'b1, 1'b1, m, StatusOk);
    r = make_rule(4, 1'b1, -1, -1, 302, 7);
    r.proto = 132;
    r.sport = 2905;
    env.acl_insert(r, StatusOk);
    settle();
    for (int i = 0; i < 8; i++) begin
      key_item k = any_key($urandom_range(1023), 1'b0);
      k.proto = 17;
      k.dport = 4789;
      expect_acl(k, 1'b1, 301, action_of(301));
      k.v6 = 1'b1;
      expect_acl(k, 1'b0, 0, 0);
      k = any_key($urandom_range(1023), 1'b1);
      k.proto = 132;
      k.sport = 2905;
      expect_acl(k, 1'b1, 302, action_of(302));
      k.v6 = 1'b0;
      expect_acl(k, 1'b0, 0, 0);
    end
    step("families kept apart");

    // Eight rules on one masked key, four of them in the stash
    progress("eight rules on one key in tuple 6");
    m = no_mask();
    m.proto = '1;
    m.vrf = '1;
    env.tuple_mask(6, 1'b1, 1'b0, m, StatusOk);
    settle();
    for (int i = 1; i <= 8; i++) begin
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
      r = make_rule(6, 1'b0, refs[i-1][0], refs[i-1][1], 400 + i, i);
      r.proto = 50;
      r.vrf = 77;
      env.acl_insert(r, StatusOk);
      settle();
      check(last_stash() == (i > 4), $sformatf(
            "rule %0d of 8 on one key: stash bit %0d", i, last_stash()));
    end
    env.expect_register(RegStashUsed, 4, "STASH_USED");
    env.expect_register(RegStashHigh, 4, "STASH_HIGH");
    begin
      bit [31:0] data;
      env.axil_read(RegIrqStatus, data);
      check(data[IrqStash], $sformatf("IRQ_STATUS %0h without the stash cause", data));
    end
    check_tuple6();
    step("rules in buckets and stash checked");

    // New bounds apply after the completion
    progress("range checker rewritten under its rules");
    set_range(12, 1'b0, 151, 151);
    set_range(11, 1'b1, 350, 350);
    set_range(1, 1'b1, 81, 79);
    settle();
    check_tuple6();
    check_tuple0();
    step("new bounds checked");

    // Everything at full rate
    progress("random keys near the rules at every ready cycle");
    env.start_traffic();
    env.cycles(6000);
    env.stop_traffic();
    step("done");
  endtask
endclass

class fhd_test_tuple_rules extends fhd_directed_base;
  function new(string name = "tuple_rules");
    super.new(name);
  endfunction

  task run();
    acl_mask m4 = no_mask();
    acl_mask m6 = no_mask();
    acl_rule r;
    acl_rule copy;
    bit [127:0] addr;
    watch();
    m4.proto = '1;
    m4.dst   = {96'h5a5a_5a5a_5a5a_5a5a_5a5a_5a5a, 32'hffff_0000};
    m4.vrf   = '1;
    m6.proto = '1;
    m6.src   = {64'hffff_ffff_0000_0000, 64'h0};

    // IPv6 masks on odd tuples
    progress("IPv6 masks on odd tuples");
    for (int t = 1; t < TupleCount; t += 2) begin
      env.tuple_mask(t, 1'b1, 1'b1, m6, StatusBadTuple);
      after($sformatf("tuple %0d refused", t));
    end

    // A tuple that holds a rule
    progress("tuple 0 with a rule");
    env.tuple_mask(0, 1'b1, 1'b0, m4, StatusOk);
    after("tuple 0 configured");
    r = make_rule(0, 1'b0, -1, -1, 1000, 3);
    env.acl_insert(r, StatusOk);
    probes.push_back(rule_key(r));
    after("rule in tuple 0");
    env.tuple_mask(0, 1'b1, 1'b0, m6, StatusTupleBusy);
    after("tuple 0 busy");
    env.tuple_mask(0, 1'b0, 1'b0, m4, StatusTupleBusy);
    after("tuple 0 removal refused");
    env.tuple_mask(0, 1'b1, 1'b1, m6, StatusTupleBusy);
    after("tuple 0 to IPv6 refused");

    // IPv6 tuple 2 claims tuple 3
    progress("IPv6 tuple 2 and its partner");
    env.tuple_mask(2, 1'b1, 1'b1, m6, StatusOk);
    after("tuple 2 configured for IPv6");
    env.tuple_mask(3, 1'b1, 1'b0, m4, StatusBadTuple);
    after("partner refused for IPv4");
    env.tuple_mask(3, 1'b0, 1'b0, m4, StatusBadTuple);
    after("partner removal refused");
    env.tuple_mask(3, 1'b1, 1'b1, m6, StatusBadTuple);
    after("partner refused for IPv6");
    r = make_rule(3, 1'b0, -1, -1, 1001, 3);
    env.acl_insert(r, StatusBadTuple);
    after("IPv4 rule in the partner refused");
    r = make_rule(3, 1'b1, -1, -1, 1002, 3);
    env.acl_insert(r, StatusBadTuple);
    after("IPv6 rule in the partner refused");
    r = make_rule(2, 1'b0, -1, -1, 1003, 3);
    env.acl_insert(r, StatusBadTuple);
    after("IPv4 rule in the IPv6 tuple refused");
    r = make_rule(0, 1'b1, -1, -1, 1004, 3);
    env.acl_insert(r, StatusBadTuple);
    after("IPv6 rule in an IPv4 tuple refused");
    r = make_rule(2, 1'b1, 0, 1, 1005, 3);
    env.acl_insert(r, StatusOk);
    probes.push_back(rule_key(r));
    after("IPv6 rule in tuple 2");
    env.tuple_mask(2, 1'b1, 1'b1, m6, StatusTupleBusy);
    after("tuple 2 busy");
    env.tuple_mask(2, 1'b1, 1'b0, m4, StatusTupleBusy);
    after("tuple 2 to IPv4 refused");

    // Partner configured before the IPv6 mask
    progress("tuple 5 configured before tuple 4 asks for IPv6");
    env.tuple_mask(5, 1'b1, 1'b0, m4, StatusOk);
    after("tuple 5 configured");
    env.tuple_mask(4, 1'b1, 1'b1, m6, StatusTupleBusy);
    after("IPv6 tuple 4 refused, partner configured");
    r = make_rule(4, 1'b1, -1, -1, 1006, 3);
    env.acl_insert(r, StatusBadTuple);
    after("rule in unconfigured tuple 4 refused");
    r = make_rule(5, 1'b0, -1, -1, 1007, 3);
    env.acl_insert(r, StatusOk);
    probes.push_back(rule_key(r));
    after("rule in tuple 5");
    env.tuple_mask(4, 1'b1, 1'b1, m6, StatusTupleBusy);
    after("IPv6 tuple 4 refused, partner holds a rule");
    env.tuple_mask(4, 1'b1, 1'b0, m4, StatusOk);
    after("IPv4 tuple 4 beside tuple 5");

    // IPv6 mask before the partner, then released
    progress("tuple 6 for IPv6 before tuple 7");
    env.tuple_mask(6, 1'b1, 1'b1, m6, StatusOk);
    after("tuple 6 configured for IPv6");
    env.tuple_mask(7, 1'b1, 1'b0, m4, StatusBadTuple);
    after("tuple 7 refused");
    env.tuple_mask(6, 1'b0, 1'b0, m6, StatusOk);
    after("tuple 6 removed");
    env.tuple_mask(7, 1'b1, 1'b0, m4, StatusOk);
    after("tuple 7 configured");
    env.tuple_mask(6, 1'b1, 1'b1, m6, StatusTupleBusy);
    after("IPv6 tuple 6 refused");
    env.tuple_mask(6, 1'b1, 1'b0, m4, StatusOk);
    after("IPv4 tuple 6");
    env.tuple_mask(6, 1'b1, 1'b0, m6, StatusOk);
    after("tuple 6 mask changed while empty");
    env.tuple_mask(7, 1'b0, 1'b1, m6, StatusOk);
    after("tuple 7 removed with the family bit set");
    env.tuple_mask(1, 1'b0, 1'b1, m6, StatusOk);
    after("unconfigured tuple 1 removed with the family bit set");
    env.tuple_mask(3, 1'b0, 1'b1, m6, StatusBadTuple);
    after("partner removal with the family bit set refused");
    r = make_rule(7, 1'b0, -1, -1, 1008, 3);
    env.acl_insert(r, StatusBadTuple);
    after("rule in removed tuple 7 refused");

    // Duplicate rules
    progress("duplicate rules");
    r = make_rule(0, 1'b0, 5, -1, 1010, 8);
    env.acl_insert(r, StatusOk);
    probes.push_back(rule_key(r));
    after("rule inserted");
    copy = r;
    copy.rule_id = 1011;
    copy.rule_priority = 9;
    copy.action = 8'h77;
    env.acl_insert(copy, StatusExists);
    after("same rule with new ID, priority and action");
    copy.src = ~copy.src;
    copy.sport = ~copy.sport;
    copy.dst[15:0] = ~copy.dst[15:0];
    copy.dst[127:32] = ~copy.dst[127:32];
    env.acl_insert(copy, StatusExists);
    after("same rule with unmasked bits changed");
    copy = r;
    copy.range1_used = 1'b1;
    copy.range1_index = 5;
    copy.rule_id = 1012;
    env.acl_insert(copy, StatusOk);
    after("same key with another range reference");
    copy.range1_index = 6;
    env.acl_insert(copy, StatusOk);
    after("same key with another range index");
    copy.range1_index = 5;
    env.acl_insert(copy, StatusExists);
    after("duplicate with two references");
    copy = r;
    copy.range1_index = 9;
    copy.rule_id = 1015;
    env.acl_insert(copy, StatusExists);
    after("duplicate with another index on an unused reference");
    copy.range0_used = 1'b0;
    copy.range0_index = 5;
    copy.rule_id = 1016;
    env.acl_insert(copy, StatusOk);
    after("rule with both references unused");
    copy.range0_index = 63;
    copy.range1_index = 63;
    env.acl_insert(copy, StatusExists);
    after("its duplicate with other unused indices");
    r = make_rule(2, 1'b1, -1, -1, 1013, 8);
    env.acl_insert(r, StatusOk);
    probes.push_back(rule_key(r));
    r.dst = ~r.dst;
    r.rule_id = 1014;
    env.acl_insert(r, StatusExists);
    after("IPv6 duplicate");

    // Duplicate routes
    progress("duplicate routes and host routes");
    addr = fhd_key_gen::random_addr();
    env.route_insert(3, 1'b0, addr, 20, 'h7_0020, StatusOk);
    probes.push_back(v4_key(3, addr[31:0]));
    after("IPv4 route");
    env.route_insert(3, 1'b0, with_junk(1'b0, addr, 20), 20, 'h7_0021, StatusExists);
    after("IPv4 duplicate with other low bits and next hop");
    env.route_insert(3, 1'b0, addr, 21, 'h7_0022, StatusOk);
    after("IPv4 route one bit longer");
    env.route_insert(4, 1'b0, addr, 20, 'h7_0023, StatusOk);
    probes.push_back(v4_key(4, addr[31:0]));
    after("IPv4 route in another VRF");
    env.route_insert(3, 1'b1, {addr[31:0], 96'h0}, 20, 'h7_0024, StatusOk);
    probes.push_back(v6_key(3, {addr[31:0], 96'h0}));
    after("IPv6 route with the same bits");
    env.route_insert(3, 1'b1, with_junk(1'b1, {addr[31:0], 96'h0}, 20), 20, 'h7_0025, StatusExists);
    after("IPv6 duplicate");
    env.route_insert(3, 1'b0, addr, 0, 'h7_0026, StatusOk);
    env.route_insert(3, 1'b0, ~addr, 0, 'h7_0027, StatusExists);
    probes.push_back(v4_key(3, ~addr[31:0]));
    after("IPv4 default and its duplicate");
    env.route_insert(3, 1'b1, addr, 66, 'h7_0066, StatusOk);
    env.route_insert(3, 1'b1, with_junk(1'b1, addr, 66), 66, 'h7_0067, StatusExists);
    probes.push_back(v6_key(3, addr));
    after("IPv6 /66 and its duplicate");

    // Duplicate host routes
    env.host_insert(3, addr, 'h7_1000, StatusOk);
    after("host route");
    env.host_insert(3, addr, 'h7_1001, StatusExists);
    after("host duplicate");
    env.host_insert(4, addr, 'h7_1002, StatusOk);
    probes.push_back(v6_key(4, addr));
    after("same host address in another VRF");
    env.host_insert(3, addr ^ 1, 'h7_1003, StatusOk);
    probes.push_back(v6_key(3, addr ^ 1));
    after("neighbour host route");
    env.host_insert(4, addr, 'h7_1004, StatusExists);
    after("done");
  endtask
endclass

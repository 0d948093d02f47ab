// Random test

class fhd_test_random extends fhd_test_base;
  int command_count = 2000;
  int backpressure;
  int key_gaps;
  int command_gaps;
  int outstanding = 6;
  bit all_updates;
  bit skip_route_delete;

  // Tuple layout chosen at the start
  bit tuple_used[TupleCount];
  bit tuple_v6[TupleCount];
  acl_mask tuple_masks[TupleCount];
  int vrfs[$];
  int next_rule_id;

  function new(string name = "random");
    super.new(name);
  endfunction

  // Prefix lengths at trie strides and one either side
  static function int boundary_length(bit v6);
    int stride_length = 6 * $urandom_range(v6 ? 11 : 6);
    int length;
    if (!v6) stride_length -= 5;
    length = stride_length + $urandom_range(2) - 1;
    if (v6 && $urandom_range(5) == 0) length = 64 + $urandom_range(2);
    if ($urandom_range(9) == 0) length = 0;
    if (length < 0) length = 0;
    if (length > (v6 ? MaxLenV6 : MaxLenV4)) length = v6 ? MaxLenV6 : MaxLenV4;
    return length;
  endfunction

  // Inserts reuse a live entry one time in odds, the rest mostly aim at one
  static function bit reuse_live(bit insert, int odds);
    if (insert) return $urandom_range(odds - 1) == 0;
    return $urandom_range(6) != 0;
  endfunction

  function int pick_vrf();
    return vrfs[$urandom_range(vrfs.size()-1)];
  endfunction

  static function bit [127:0] field_mask(int width);
    bit [127:0] m = '0;
    case ($urandom_range(
        3
    ))
      0: m = '0;
      1: m = '1;
      default: m = ~('1 >> $urandom_range(width));
    endcase
    if (width < 128) m = m >> (128 - width);
    return m;
  endfunction

  // Random tuple masks, some of them IPv6 pairs
  task configure_tuples();
    acl_mask m;
    for (int t = 0; t < TupleCount; t++) tuple_used[t] = 1'b0;
    for (int pair = 0; pair < TupleCount / 2; pair++) begin
      bit v6 = $urandom_range(4) < 2;
      for (int t = 2 * pair; t < 2 * pair + (v6 ? 1 : 2); t++) begin
        if (!v6 && $urandom_range(6) == 0) continue;
        m.vrf = $urandom_range(2) == 0 ? '0 : '1;
        m.proto = $urandom_range(1) == 0 ? '0 : '1;
        m.dscp = $urandom_range(3) == 0 ? '1 : '0;
        m.sport = 16'(field_mask(16));
        m.dport = 16'(field_mask(16));
        m.src = field_mask(v6 ? 128 : 32);
        m.dst = field_mask(v6 ? 128 : 32);
        tuple_used[t] = 1'b1;
        tuple_v6[t] = v6;
        tuple_masks[t] = m;
        env.tuple_mask(t, 1'b1, v6, m, StatusOk);
      end
    end

    // Refused mask commands
    env.tuple_mask(1 + 2 * $urandom_range(3), 1'b1, 1'b1, m, StatusBadTuple);
    for (int t = 0; t < TupleCount; t += 2)
      if (tuple_used[t] && tuple_v6[t]) begin
        env.tuple_mask(t + 1, 1'b1, 1'b0, m, StatusBadTuple);
        break;
      end
  endtask

  // Range checkers, a few of them empty
  task configure_ranges();
    for (int i = 0; i < RangeCount; i++) begin
      int low = $urandom_range(1) ? $urandom_range(1023) : $urandom_range(65535);
      int high = low + $urandom_range(3) * $urandom_range(2000);
      if (high > 65535) high = 65535;
      if ($urandom_range(9) == 0) high = low - 1 - $urandom_range(10);
      if ($urandom_range(9) == 0) begin
        low  = 0;
        high = 65535;
      end
      if (high < 0) high = 0;
      env.range_write(i, 1'($urandom_range(1)), low, high);
    end
  endtask

  // Route commands
  task random_route(bit [7:0] opcode);
    route_entry live[$];
    bit v6 = $urandom_range(4) < 2;
    int vrf = pick_vrf();
    int length = boundary_length(v6);
    bit [127:0] addr = fhd_key_gen::random_addr();
    env.model.live_routes(live);

    // Reuse or extend a live route
    if (live.size() > 0 && reuse_live(opcode == OpRouteInsert, 2)) begin
      route_entry base = live[$urandom_range(live.size()-1)];
      v6  = base.v6;
      vrf = base.vrf;
      if (opcode == OpRouteInsert && $urandom_range(9) != 0) begin
        length = base.length + $urandom_range(12) - 4;
        if (length < 0) length = 0;
        if (length > (v6 ? MaxLenV6 : MaxLenV4)) length = v6 ? MaxLenV6 : MaxLenV4;
        addr = (addr & ~fhd_model::prefix_mask(v6, base.length)) | base.prefix;
      end else begin
        length = base.length;
        addr   = base.prefix | (addr & ~fhd_model::prefix_mask(v6, length));
      end
    end
    if ($urandom_range(99) == 0) length = v6 ? 67 + $urandom_range(60) : 33 + $urandom_range(30);
    case (opcode)
      OpRouteInsert: env.route_insert(vrf, v6, addr, length, $urandom_range((1 << 20) - 1));
      OpRouteReplace: env.route_replace(vrf, v6, addr, length, $urandom_range((1 << 20) - 1));
      default: env.route_delete(vrf, v6, addr, length);
    endcase
  endtask

  // Host route commands, often under a live IPv6 route
  task random_host(bit [7:0] opcode);
    host_entry hosts[$];
    route_entry live[$];
    int vrf = pick_vrf();
    bit [127:0] addr = fhd_key_gen::random_addr();
    env.model.live_hosts(hosts);
    env.model.live_routes(live);
    if (hosts.size() > 0 && reuse_live(opcode == OpHostInsert, 20)) begin
      host_entry base = hosts[$urandom_range(hosts.size()-1)];
      vrf  = base.vrf;
      addr = base.addr;
    end else if (live.size() > 0 && $urandom_range(1) == 0) begin
      route_entry base = live[$urandom_range(live.size()-1)];
      if (base.v6) begin
        vrf  = base.vrf;
        addr = (addr & ~fhd_model::prefix_mask(1'b1, base.length)) | base.prefix;
      end
    end
    case (opcode)
      OpHostInsert: env.host_insert(vrf, addr, $urandom_range((1 << 20) - 1));
      OpHostReplace: env.host_replace(vrf, addr, $urandom_range((1 << 20) - 1));
      default: env.host_delete(vrf, addr);
    endcase
  endtask

  // ACL rule commands
  task random_rule(bit [7:0] opcode);
    acl_rule live[$];
    acl_rule r = '{default: 0};
    int tuples[$];
    for (int t = 0; t < TupleCount; t++) if (tuple_used[t]) tuples.push_back(t);
    env.model.live_rules(live);
    if (tuples.size() == 0) return;
    r.tuple = tuples[$urandom_range(tuples.size()-1)];
    r.v6 = tuple_v6[r.tuple];
    r.vrf = 10'(pick_vrf());
    r.src = fhd_key_gen::random_addr();
    r.dst = fhd_key_gen::random_addr();
    r.proto = ($urandom_range(1) == 1) ? 8'(6 + 11 * $urandom_range(1)) : 8'($urandom());
    r.sport = fhd_key_gen::random_port();
    r.dport = fhd_key_gen::random_port();
    r.dscp = 6'($urandom_range(3));
    r.range0_used = $urandom_range(2) == 0;
    r.range1_used = $urandom_range(4) == 0;
    r.range0_index = 6'($urandom());
    r.range1_index = 6'($urandom());

    // Same identity as a live rule, or one that differs only in its ranges
    if (live.size() > 0 && reuse_live(opcode == OpAclInsert, 10)) begin
      acl_rule base = live[$urandom_range(live.size()-1)];
      r.tuple = base.tuple;
      r.v6 = base.v6;
      r.vrf = base.vrf;
      r.src = base.src;
      r.dst = base.dst;
      r.proto = base.proto;
      r.sport = base.sport;
      r.dport = base.dport;
      r.dscp = base.dscp;
      if (opcode != OpAclInsert || $urandom_range(1) == 0) begin
        r.range0_used = base.range0_used;
        r.range1_used = base.range1_used;
        if (base.range0_used) r.range0_index = base.range0_index;
        if (base.range1_used) r.range1_index = base.range1_index;
      end
    end
    r.rule_id = 14'(next_rule_id);
    next_rule_id = (next_rule_id + 1 + $urandom_range(3)) % (1 << RuleIdBits);
    if (live.size() > 0 && $urandom_range(19) == 0)
      r.rule_id = live[$urandom_range(live.size()-1)].rule_id;
    r.rule_priority = 16'($urandom_range(15));
    if ($urandom_range(9) == 0) r.rule_priority = 16'($urandom());
    r.action = 8'($urandom());

    // Wrong tuple or family now and then
    if ($urandom_range(49) == 0) begin
      if ($urandom_range(1) == 0) r.tuple = $urandom_range(TupleCount - 1);
      else r.v6 = !r.v6;
    end
    if (opcode == OpAclInsert) env.acl_insert(r);
    else env.acl_delete(r);
  endtask

  // Commands with nothing to do with tables
  task random_odd();
    bit [63:0] beats[$];
    int length;
    case ($urandom_range(
        3
    ))
      0: env.nop();
      1: begin
        beats = '{{48'($urandom()), 8'($urandom()), 8'h0C + 8'($urandom_range(8'hf3))}};
        repeat ($urandom_range(7)) beats.push_back({$urandom(), $urandom()});
        env.raw_packet(beats);
      end
      2: begin
        beats = '{{48'($urandom()), 8'($urandom()), 8'h07}};
        repeat ($urandom_range(3)) beats.push_back({$urandom(), $urandom()});
        env.raw_packet(beats);
      end
      default: begin
        bit [7:0] opcode = 8'($urandom_range(11));
        if (opcode == 8'h07) opcode = OpNop;
        length = opcode_beats(opcode) + ($urandom_range(1) ? 1 : -1);
        if (length == 0) length = 2;
        beats = '{{48'($urandom()), 8'($urandom()), opcode}};
        repeat (length - 1) beats.push_back({$urandom(), $urandom()});
        env.raw_packet(beats);
      end
    endcase
  endtask

  // Tuple mask on a tuple that holds rules, or removal of an empty one
  task random_tuple_change();
    acl_rule live[$];
    env.model.live_rules(live);
    if (live.size() > 0 && (!all_updates || $urandom_range(1) == 0)) begin
      acl_rule base = live[$urandom_range(live.size()-1)];
      env.tuple_mask(base.tuple, 1'b1, tuple_v6[base.tuple], tuple_masks[base.tuple]);
    end else if (all_updates) begin
      int t = $urandom_range(TupleCount - 1);
      if (!env.model.tuple_has_rule(t) && !env.model.tuple_is_partner(t)) tuple_used[t] = 1'b0;
      env.tuple_mask(t, 1'b0, 1'($urandom_range(1)), tuple_masks[$urandom_range(TupleCount-1)]);
    end
  endtask

  task one_command();
    int pick = $urandom_range(99);
    if (pick < 38) random_route(OpRouteInsert);
    else if (pick < 52) random_host(OpHostInsert);
    else if (pick < 80) random_rule(OpAclInsert);
    else if (pick < 84) random_odd();
    else if (pick < 87)
      env.range_write($urandom_range(RangeCount - 1), 1'($urandom_range(1)), $urandom_range(2000),
                      $urandom_range(4000));
    else if (pick < 89) random_tuple_change();
    else if (!all_updates) random_route(OpRouteInsert);
    else if (pick < 92) random_route(OpRouteReplace);
    else if (pick < 95) random_route(skip_route_delete ? OpRouteReplace : OpRouteDelete);
    else if (pick < 96) random_host(OpHostReplace);
    else if (pick < 97) random_host(OpHostDelete);
    else random_rule(OpAclDelete);
  endtask

  task run();
    int choices[3] = '{25, 50, 90};
    backpressure = choices[$urandom_range(2)];
    command_gaps = ($urandom_range(1) == 0) ? $urandom_range(50) : 0;
    void'($value$plusargs("commands=%d", command_count));
    void'($value$plusargs("backpressure=%d", backpressure));
    void'($value$plusargs("key_gaps=%d", key_gaps));
    void'($value$plusargs("command_gaps=%d", command_gaps));
    all_updates = $test$plusargs("updates=all");
    skip_route_delete = $test$plusargs("no_route_delete");
    next_rule_id = $urandom_range(100);
    vrfs = '{0, 1, 1023, $urandom_range(1023), $urandom_range(1023)};
    env.key_generator.vrfs = vrfs;
    progress($sformatf(
             "%0d commands, %s, backpressure %0d%%, key gaps %0d%%, command gaps %0d%%",
             command_count,
             all_updates ? "every update" : "inserts only",
             backpressure,
             key_gaps,
             command_gaps
             ));

    // Tuples and ranges first, under traffic
    env.set_cpl_backpressure(backpressure);
    env.cmd_driver.gap_percent = command_gaps;
    env.start_traffic(key_gaps);
    configure_tuples();
    configure_ranges();
    env.wait_quiet();
    progress("tuples and range checkers configured");

    // Commands interleaved with lookups at every ready cycle
    env.start_traffic(key_gaps);
    for (int i = 1; i <= command_count; i++) begin
      while (env.scoreboard.commands.size() - env.scoreboard.completed >= outstanding)
      env.cycles(1);
      one_command();
      if (i % 100 == 0)
        progress($sformatf(
                 "%0d commands, %0d results checked, %0d errors",
                 i,
                 env.scoreboard.results_checked,
                 env.errors()
                 ));
    end
    env.stop_traffic();
    env.wait_quiet();

    progress($sformatf(
             "tables hold %0d IPv4 and %0d IPv6 routes, %0d host routes, %0d rules",
             env.model.routes_v4,
             env.model.routes_v6,
             env.model.host_routes,
             env.model.acl_rules
             ));
    env.check_counters();

    // Route update time at full lookup load, without completion backpressure
    if ($test$plusargs("update_targets") && env.scoreboard.route_updates > 0) begin
      int mean = int'(env.scoreboard.route_update_sum / env.scoreboard.route_updates);
      progress($sformatf(
               "route updates: mean %0d, max %0d cycles", mean, env.scoreboard.route_update_max));
      env.scoreboard.check(backpressure == 0 && key_gaps == 0,
                           "update targets need full lookup load and no completion backpressure");
      env.scoreboard.check(mean <= 400, $sformatf("route update mean %0d cycles is over 400", mean
                           ));
      env.scoreboard.check(
          env.scoreboard.route_update_max <= 2000, $sformatf(
          "route update took %0d cycles, over 2000", env.scoreboard.route_update_max));
    end
  endtask
endclass

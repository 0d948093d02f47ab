// Commands in the first cycle after reset

// Commands of every update engine queued while rst_n is low, so that the first beat is offered
// from the first cycle after reset and taken in the first cycle that s_cmd_tready is high, with
// keys offered from the same cycle. The commands write the first and the last row of the root
// table, of both host ways and of both ways of an ACL tuple, so that one of them meets the row
// that the sweep writes last, and they run back to back. Rounds follow a reset of 16 cycles, a one-cycle reset under traffic, and a reset
// with the completion stream held back.
class fhd_test_update_first_cycle extends fhd_update_base;
  bit [127:0] hosts[$];
  int host_hops[$];
  acl_rule rules[$];
  acl_rule ranged;
  acl_mask mask;
  int vrf = 77;
  int route_hops[2];
  longint released;
  localparam int RangeIndex = 12;
  localparam int RangePort = 4242;

  function new(string name = "update_first_cycle");
    super.new(name);
  endfunction

  // Host address whose rows in both ways are the given ones
  function bit find_host(int row0, int row1, output bit [127:0] addr);
    fhd_h3_ref::vector_t free = '0;
    fhd_h3_ref::vector_q_t found;
    fhd_h3_ref::vector_t base;
    free[127:0] = '1;
    base = fhd_h3_ref::host_key(10'(vrf), fhd_key_gen::random_addr());
    found = fhd_cuckoo_base::steer(1'b1, 1, base, free, row0, -1, 1);
    if (found.size() == 0) return 1'b0;
    found = fhd_cuckoo_base::steer(1'b1, 0, found[0], free, row1, -1, 1);
    if (found.size() == 0) return 1'b0;
    addr = found[0][127:0];
    return 1'b1;
  endfunction

  // Hash inputs that a tuple 7 rule may vary: IPv4 addresses and ports
  static function fhd_h3_ref::vector_t rule_free();
    fhd_h3_ref::vector_t free = '0;
    free[205:174] = '1;
    free[77:46] = '1;
    free[37:6] = '1;
    return free;
  endfunction

  // Tuple 7 rule whose rows in both ways are the given ones
  function bit find_rule(int row0, int row1, int rule_id, output acl_rule r);
    fhd_h3_ref::vector_t free = rule_free();
    fhd_h3_ref::vector_q_t found;
    acl_rule base = make_rule(7, 1'b0, -1, -1, rule_id, rule_id % 7);
    base.src[127:32] = '0;
    base.dst[127:32] = '0;
    found = fhd_cuckoo_base::steer(1'b0, 1, fhd_cuckoo_base::rule_input(base, mask), free, row0,
                                   -1, 1);
    if (found.size() == 0) return 1'b0;
    found = fhd_cuckoo_base::steer(1'b0, 0, found[0], free, row1, -1, 1);
    if (found.size() == 0) return 1'b0;
    r = fhd_cuckoo_base::rule_from(base, found[0]);
    return 1'b1;
  endfunction

  // Queue the commands and their keys while rst_n is still low
  task queue_commands(int round);
    key_item keys[$];
    route_hops[0] = take_hop();
    route_hops[1] = take_hop();
    env.route_insert(1023, 1'b1, 128'h0, 0, route_hops[1], StatusOk);
    env.route_insert(0, 1'b0, {96'h0, 32'h0a00_0000}, 8, route_hops[0], StatusOk);
    foreach (hosts[i]) begin
      host_hops[i] = take_hop();
      env.host_insert(vrf, hosts[i], host_hops[i], StatusOk);
    end
    env.tuple_mask(7, 1'b1, 1'b0, mask, StatusOk);
    foreach (rules[i]) env.acl_insert(rules[i], StatusOk);
    env.range_write(RangeIndex, 1'b1, RangePort, RangePort, StatusOk);
    env.acl_insert(ranged, StatusOk);

    keys.push_back(v6_key(1023, fhd_key_gen::random_addr()));
    keys.push_back(v4_key(0, {8'd10, 24'($urandom())}));
    foreach (hosts[i]) keys.push_back(v6_key(vrf, hosts[i]));
    foreach (rules[i]) keys.push_back(rule_key(rules[i]));
    keys.push_back(rule_key(ranged));
    flood(keys);
  endtask

  // Reset with the commands queued at release, then check that both streams take their first
  // transfer in the first cycle they are ready
  task reset_and_queue(int round, int hold);
    longint key_cycle = 0;
    longint cmd_cycle = 0;
    bit key_offered;
    bit cmd_offered;
    stop_flood();
    @(posedge env.sys.clk);
    env.sys.rst_n <= 1'b0;
    env.key_driver.flush();
    env.cmd_driver.flush();
    repeat (hold) @(posedge env.sys.clk);
    env.scoreboard.reset();
    expected.delete();
    completions.delete();
    queue_commands(round);
    env.sys.rst_n <= 1'b1;
    released = env.sys.cycle;

    while ((key_cycle == 0 || cmd_cycle == 0) && env.sys.cycle - released < SweepRows + 2000) begin
      @(posedge env.sys.clk);
      if (key_cycle == 0 && env.key.key_ready) begin
        key_cycle   = env.sys.cycle;
        key_offered = env.key.key_valid;
      end
      if (cmd_cycle == 0 && env.cmd.tready) begin
        cmd_cycle   = env.sys.cycle;
        cmd_offered = env.cmd.tvalid;
      end
    end
    check(key_cycle - released >= SweepRows && key_cycle - released <= SweepRows + 16, $sformatf(
          "first key_ready %0d cycles after reset", key_cycle - released));
    check(cmd_cycle == key_cycle, $sformatf(
          "first s_cmd_tready %0d cycles after reset, first key_ready after %0d",
          cmd_cycle - released,
          key_cycle - released
          ));
    check(key_offered && cmd_offered, "key or command not offered in the first ready cycle");
    progress($sformatf(
             "round %0d: reset of %0d cycles, first key and first command beat taken %0d cycles after release",
             round,
             hold,
             cmd_cycle - released
             ));
  endtask

  // Tables as the commands left them, with the flood stopped
  task expect_tables(string text);
    wait_commands();
    env.set_cpl_backpressure(0);
    drain_results();
    quiet_point(text);
    expect_route(v6_key(1023, fhd_key_gen::random_addr()), 1'b1, 1'b0, route_hops[1]);
    expect_route(v4_key(0, {8'd10, 24'($urandom())}), 1'b1, 1'b0, route_hops[0]);
    expect_route(v4_key(0, {8'd11, 24'($urandom())}), 1'b0, 1'b0, 0);
    foreach (hosts[i]) expect_route(v6_key(vrf, hosts[i]), 1'b1, 1'b1, host_hops[i]);
    foreach (rules[i]) expect_acl(rule_key(rules[i]), 1'b1, rules[i].rule_id, rules[i].action);
    begin
      key_item k = rule_key(ranged);
      expect_acl(k, 1'b1, ranged.rule_id, ranged.action);
      k.dport = RangePort + 1;
      expect_acl(k, 1'b0, 0, 0);
    end
    env.expect_register(RegHostRoutes, hosts.size(), "HOST_ROUTES");
    env.expect_register(RegAclRules, rules.size() + 1, "ACL_RULES");
    step(text);
  endtask

  task run();
    int last_host = SweepRows - 1;
    bit [127:0] addr;
    acl_rule r;
    fhd_h3_ref::vector_q_t colliding;
    start_watchdog();
    watch();
    mask = fhd_cuckoo_base::full_mask(1'b0);

    // Two hosts on the last row of both ways, one on the first rows
    if (!find_host(last_host, last_host, addr)) begin
      check(1'b0, "hash reference: no host address on the last rows");
      return;
    end
    hosts.push_back(addr);
    colliding = fhd_h3_ref::host_collide(10'(vrf), addr, 2);
    hosts.push_back(colliding[1][127:0]);
    if (!find_host(0, 0, addr)) begin
      check(1'b0, "hash reference: no host address on the first rows");
      return;
    end
    hosts.push_back(addr);
    foreach (hosts[i]) host_hops.push_back(0);

    // Two tuple 7 rules on the last rows of both ways, one on the first rows
    if (!find_rule(319, 319, 1100, r)) begin
      check(1'b0, "hash reference: no rule on the last ACL rows");
      return;
    end
    rules.push_back(r);
    colliding = fhd_h3_ref::acl_collide(fhd_cuckoo_base::rule_input(r, mask), rule_free(), 2);
    r = fhd_cuckoo_base::rule_from(r, colliding[1]);
    r.rule_id = 1101;
    r.action = action_of(1101);
    rules.push_back(r);
    if (!find_rule(0, 0, 1102, r)) begin
      check(1'b0, "hash reference: no rule on the first ACL rows");
      return;
    end
    rules.push_back(r);
    ranged = make_rule(7, 1'b0, RangeIndex, -1, 1103, 3);
    ranged.src[127:32] = '0;
    ranged.dst[127:32] = '0;
    ranged.dport = RangePort;
    foreach (hosts[i])
      progress($sformatf(
               "host %0d on way 0 row %0d, way 1 row %0d",
               i,
               fhd_h3_ref::host_row(
                   10'(vrf), hosts[i], 0
               ),
               fhd_h3_ref::host_row(
                   10'(vrf), hosts[i], 1
               )
               ));
    foreach (rules[i])
      progress($sformatf(
               "tuple 7 rule %0d on way 0 row %0d, way 1 row %0d",
               i,
               fhd_cuckoo_base::rule_row(
                   rules[i], mask, 0
               ),
               fhd_cuckoo_base::rule_row(
                   rules[i], mask, 1
               )
               ));

    // Reset of 16 cycles
    reset_and_queue(0, 16);
    expect_tables("after a reset of 16 cycles");

    // One-cycle reset with keys and commands in flight
    begin
      int first = env.last_command();
      flood('{v4_key(0, 32'h0a01_0203), v6_key(vrf, hosts[0])});
      for (int i = 0; i < 6; i++)
        env.route_insert(vrf, 1'b1, fhd_key_gen::random_addr(), 40 + i, take_hop());
      while (env.scoreboard.received < first + 2) @(posedge env.sys.clk);
      env.cycles(5);
      check(env.scoreboard.completed < env.scoreboard.commands.size(),
            "no command in flight at the reset");
    end
    reset_and_queue(1, 1);
    expect_tables("after a one-cycle reset under traffic");

    // Completion stream held from the release, then taken one cycle at a time
    set_completions(100);
    reset_and_queue(2, 16);
    drain_by_pulses(20);
    expect_tables("after a reset with the completions held back");
  endtask
endclass

// One-cycle reset tests

class fhd_reset_short_base extends fhd_directed_base;
  acl_rule pair_base;
  longint released;

  // Range references of the rules that share one bucket pair, unused as -1
  int pair_ranges[10][2] = '{
      '{-1, -1},
      '{0, -1},
      '{-1, 0},
      '{1, -1},
      '{-1, 1},
      '{0, 1},
      '{2, -1},
      '{-1, 2},
      '{1, 2},
      '{3, 3}
  };

  function new(string name);
    super.new(name);
  endfunction

  // Rule of tuple 0 that differs from the others of its set only in its range references. Under
  // an all-zero mask every rule of the set has the same masked key and so the same bucket pair.
  function acl_rule pair_rule(int index);
    acl_rule r = pair_base;
    int range0 = pair_ranges[index][0];
    int range1 = pair_ranges[index][1];
    r.range0_used = range0 >= 0;
    r.range0_index = (range0 >= 0) ? 6'(range0) : 6'(0);
    r.range1_used = range1 >= 0;
    r.range1_index = (range1 >= 0) ? 6'(range1) : 6'(0);
    r.rule_id = 14'(700 + index);
    r.rule_priority = 16'(10 + index);
    r.action = action_of(700 + index);
    return r;
  endfunction

  // Configure tuple 0 as IPv4 with an all-zero mask
  task zero_mask_tuple();
    env.tuple_mask(0, 1'b1, 1'b0, no_mask(), StatusOk);
  endtask

  // Insert the first six rules of the set: four fill the bucket pair and two go to the stash
  task insert_pair_rules(string text);
    int first;
    settle();
    first = completions.size();
    for (int i = 0; i < 6; i++) env.acl_insert(pair_rule(i), StatusOk);
    settle();
    check(completions.size() == first + 6, $sformatf(
          "%s: %0d completions for six inserts", text, completions.size() - first));
    for (int i = 0; i < 6 && first + i < completions.size(); i++)
      check(completions[first+i][48] == (i >= 4), $sformatf(
            "%s: insert %0d of the bucket pair has stash bit %0b, expected %0b",
            text,
            i,
            completions[first+i][48],
            i >= 4
            ));
    env.expect_register(RegStashUsed, 2, $sformatf("STASH_USED %s", text));
    env.expect_register(RegStashHigh, 2, $sformatf("STASH_HIGH %s", text));
  endtask

  // Look up a key and expect a miss on both route and ACL
  task expect_miss(key_item k);
    directed_expectation e;
    k.tag = next_tag++;
    e.tag = k.tag;
    e.key = k;
    e.check_route = 1'b1;
    e.check_acl = 1'b1;
    e.result = '{default: 0};
    expected.push_back(e);
    env.lookup(k);
  endtask

  // Drive rst_n low for exactly one cycle and present a register read in the first cycle after it.
  // Read state 1 places the reset cycle right after the block accepts a STASH_USED read, and read
  // state 2 after it presents the read data, which is never taken.
  task reset_one_cycle(int read_state, bit [11:0] first_addr, output bit [31:0] first_data);
    int waited = 0;
    int accepted_at = -1;
    int stale = 0;
    bit answered = 1'b0;
    first_data = '1;
    env.axil_driver.lock.get();
    @(posedge env.sys.clk);

    // Leave a read in flight
    if (read_state > 0) begin
      env.axil.arvalid <= 1'b1;
      env.axil.araddr  <= RegStashUsed;
      env.axil.rready  <= 1'b0;
      do begin
        @(posedge env.sys.clk);
        waited++;
      end while (!env.axil.arready && waited < 100);
      check(env.axil.arready, "read before the reset never accepted");
      env.axil.arvalid <= 1'b0;
      if (read_state > 1) begin
        do begin
          @(posedge env.sys.clk);
          waited++;
        end while (!env.axil.rvalid && waited < 100);
        check(env.axil.rvalid, "read data before the reset never presented");
      end
    end

    // Lower rst_n together with every valid, as reset_dut does
    env.sys.rst_n <= 1'b0;
    env.stop_traffic();
    env.key_driver.flush();
    env.cmd_driver.flush();
    env.axil_driver.idle_outputs();
    @(posedge env.sys.clk);

    // Raise it at the next edge, with the read presented
    env.scoreboard.reset();
    env.set_cpl_backpressure(0);
    expected.delete();
    completions.delete();
    env.axil.arvalid <= 1'b1;
    env.axil.araddr  <= first_addr;
    env.axil.rready  <= 1'b1;
    env.sys.rst_n    <= 1'b1;
    released = env.sys.cycle;

    // Take the answer, and no response from before the reset
    waited   = 0;
    do begin
      @(posedge env.sys.clk);
      waited++;
      if (env.axil.bvalid) stale++;
      if (env.axil.rvalid && accepted_at < 0) stale++;
      else if (env.axil.rvalid) begin
        answered   = 1'b1;
        first_data = env.axil.rdata;
      end
      if (env.axil.arvalid && env.axil.arready && accepted_at < 0) begin
        accepted_at = waited;
        env.axil.arvalid <= 1'b0;
      end
    end while (!answered && waited < 100);
    env.axil.arvalid <= 1'b0;
    env.axil.rready  <= 1'b0;
    env.axil_driver.lock.put();
    check(stale == 0, $sformatf("%0d AXI4-Lite responses from before the reset after it", stale));
    check(accepted_at == 2, $sformatf(
          "read presented in the first cycle after the reset accepted at edge %0d, expected 2",
          accepted_at
          ));
    check(answered, "read presented in the first cycle after the reset never answered");
    progress($sformatf(
             "read of %03h presented in the first cycle after the reset: accepted at edge %0d, data %0h",
             first_addr,
             accepted_at,
             first_data
             ));
  endtask

  // Every register of the map at its reset value, during the sweep or after it
  task check_cleared_registers(bit sweep_over, string when);
    bit [31:0] data;
    env.expect_register(RegStashUsed, 0, {"STASH_USED ", when});
    env.expect_register(RegStashHigh, 0, {"STASH_HIGH ", when});
    env.expect_register(RegId, IdValue, {"ID ", when});
    env.expect_register(RegVersion, VersionValue, {"VERSION ", when});
    env.expect_register(RegScratch, 0, {"SCRATCH ", when});
    env.expect_register(RegCtrl, 0, {"CTRL ", when});
    env.expect_register(RegStatus, sweep_over ? 32'h4 : 32'h1, {"STATUS ", when});
    env.axil_read(RegSweepRow, data);
    if (sweep_over)
      check(data == SweepRows, $sformatf(
            "SWEEP_ROW reads %0d %s, expected %0d", data, when, SweepRows));
    else check(data < SweepRows, $sformatf("SWEEP_ROW reads %0d %s", data, when));
    env.expect_register(RegIrqStatus, sweep_over ? 32'h1 << IrqSweep : 32'h0, {"IRQ_STATUS ", when
                        });
    env.expect_register(RegIrqEnable, 0, {"IRQ_ENABLE ", when});
    env.expect_register(RegLookupLo, 0, {"LOOKUP_LO ", when});
    env.expect_register(RegLookupHi, 0, {"LOOKUP_HI ", when});
    env.expect_register(RegCmdCount, 0, {"CMD_COUNT ", when});
    env.expect_register(RegCmdErrors, 0, {"CMD_ERRORS ", when});
    env.expect_register(RegRoutesV4, 0, {"ROUTES_V4 ", when});
    env.expect_register(RegRoutesV6, 0, {"ROUTES_V6 ", when});
    env.expect_register(RegHostRoutes, 0, {"HOST_ROUTES ", when});
    env.expect_register(RegAclRules, 0, {"ACL_RULES ", when});
    env.expect_register(RegUpdateMax, 0, {"UPDATE_MAX ", when});
    for (int p = 0; p < PoolCount; p++)
      env.expect_register(RegPoolFree + 12'(4 * p), PoolResetFree[p], $sformatf(
                          "POOL_FREE[%0d] %s", p, when));
    check(!env.sys.irq, {"irq high ", when});
    if (!sweep_over)
      check(!env.key.key_ready, {"sweep over before the registers were read ", when});
    progress({"registers at their reset values ", when});
  endtask

  // Wait for the sweep of the one-cycle reset to end
  task wait_sweep();
    longint ready_at;
    while (!env.key.key_ready && env.sys.cycle - released < SweepRows + 1000)
      @(posedge env.sys.clk);
    ready_at = env.sys.cycle - released;
    check(env.key.key_ready && ready_at >= SweepRows && ready_at <= SweepRows + 16, $sformatf(
          "key_ready %0d cycles after the one-cycle reset", ready_at));
    progress($sformatf("sweep over, key_ready %0d cycles after the release", ready_at));
  endtask

  // Keys that a stale stash rule of the set would hit: every reset checker holds source port 0
  task expect_pair_misses();
    for (int i = 0; i < 6; i++) begin
      key_item k = rule_key(pair_rule(i));
      k.sport = 0;
      expect_miss(k);
      k.sport = fhd_key_gen::random_port();
      expect_miss(k);
    end
  endtask

  // Tuple 0 empty: nothing hits before and after its mask is written again, and the same six
  // rules land as before, four in the buckets and two in the stash
  task check_pair_empty(string text);
    expect_pair_misses();
    settle();
    zero_mask_tuple();
    settle();
    expect_pair_misses();
    settle();
    insert_pair_rules($sformatf("after the reset %s", text));
    for (int i = 0; i < 6; i++) begin
      key_item k = rule_key(pair_rule(i));
      k.sport = 0;
      probe(k);
      k.sport = fhd_key_gen::random_port();
      probe(k);
    end
    step($sformatf("tuple 0 empty after the reset %s, and refilled", text));
  endtask
endclass

// The sequence as seen: two rules in the stash, then rst_n low for one cycle
class fhd_test_reset_one_cycle extends fhd_reset_short_base;
  function new(string name = "reset_one_cycle");
    super.new(name);
  endfunction

  task run();
    bit [31:0] first_data;
    watch();
    pair_base = make_rule(0, 1'b0, -1, -1, 700, 10);

    progress("tuple 0 IPv4 with an all-zero mask, six rules on one bucket pair");
    zero_mask_tuple();
    insert_pair_rules("before the reset");
    env.check_counters();

    progress("rst_n low for one cycle, STASH_USED read in the first cycle after it");
    reset_one_cycle(0, RegStashUsed, first_data);
    check(first_data == 0, $sformatf(
          "STASH_USED read in the first cycle after the reset returns %0d", first_data));
    check_cleared_registers(1'b0, "during the sweep");
    wait_sweep();
    check_cleared_registers(1'b1, "after the sweep");
    env.check_counters();

    progress("tables empty after the reset");
    check_pair_empty("with the buckets quiet");
  endtask
endclass

// One-cycle resets under traffic, with keys, commands, completions and a register read in flight
class fhd_test_reset_one_cycle_traffic extends fhd_reset_short_base;
  bit polling;
  bit poll_stopped;
  int vrf;
  bit [127:0] addr;
  acl_rule tuple1_rules[$];
  acl_mask tuple1_mask;

  function new(string name = "reset_one_cycle_traffic");
    super.new(name);
  endfunction

  // Tables of every kind, registers away from their reset values, and keys that hit
  task load();
    acl_mask m = no_mask();
    acl_rule r;
    addr = fhd_key_gen::random_addr();
    env.axil_write(RegScratch, 32'h5eed_0000 | 32'(vrf));
    env.axil_write(RegIrqEnable, 32'h7);
    env.range_write(0, 1'b0, 1000, 2000, StatusOk);
    env.range_write(1, 1'b1, 0, 1023, StatusOk);
    env.range_write(2, 1'b0, 0, 0, StatusOk);
    env.range_write(3, 1'b1, 443, 443, StatusOk);
    zero_mask_tuple();
    insert_pair_rules("before the reset");

    // Second tuple, on protocol and destination /16
    m.proto = '1;
    m.dst = {96'h0, 32'hffff_0000};
    tuple1_mask = m;
    env.tuple_mask(1, 1'b1, 1'b0, m, StatusOk);
    tuple1_rules.delete();
    for (int i = 0; i < 2; i++) begin
      r = make_rule(1, 1'b0, (i == 0) ? 0 : -1, -1, 720 + i, 40 + i);
      tuple1_rules.push_back(r);
      env.acl_insert(r, StatusOk);
      probes.push_back(rule_key(r));
    end

    // Routes, a host route, and one refused command
    env.route_insert(vrf, 1'b0, addr, 0, 'h6_0000, StatusOk);
    env.route_insert(vrf, 1'b0, addr, 16, 'h6_0016, StatusOk);
    env.route_insert(vrf, 1'b0, addr, 24, 'h6_0024, StatusOk);
    env.route_insert(vrf, 1'b1, addr, 48, 'h6_0048, StatusOk);
    env.route_insert(vrf, 1'b1, addr, 66, 'h6_0066, StatusOk);
    env.host_insert(vrf, addr, 'h6_0128, StatusOk);
    env.route_insert(vrf, 1'b0, addr, 16, 'h6_0017, StatusExists);
    probes.push_back(v4_key(vrf, addr[31:0]));
    probes.push_back(v4_key(vrf, addr[31:0] ^ 32'h100));
    probes.push_back(v6_key(vrf, addr));
    probes.push_back(v6_key(vrf, addr ^ 1));
    probes.push_back(v6_key(vrf, addr ^ (128'h1 << 70)));
    after("tables loaded");
    env.expect_register(RegStashHigh, 2, "STASH_HIGH after the load");
  endtask

  // Register reads under traffic until the reset takes the bus
  task poll_registers();
    bit [31:0] data;
    int count = 0;
    while (polling) begin
      case (count % 3)
        0: begin
          env.axil_read(RegStashUsed, data);
          check(data >= 1 && data <= 6, $sformatf("STASH_USED reads %0d under traffic", data));
        end
        1: begin
          env.axil_read(RegScratch, data);
          check(data == (32'h5eed_0000 | 32'(vrf)), $sformatf(
                "SCRATCH reads %0h under traffic", data));
        end
        default: env.axil_read(RegLookupLo, data);
      endcase
      count++;
    end
    poll_stopped = 1'b1;
  endtask

  // Commands of every kind under full key load, and the reset a number of cycles after the last
  // beat of command number at_command of this burst
  task traffic_and_reset(int at_command, int offset, int read_state);
    int first = env.last_command();
    int target;
    int waited = 0;
    bit [31:0] first_data;
    env.set_cpl_backpressure(30);
    env.start_traffic();
    polling = 1'b1;
    poll_stopped = 1'b0;
    fork
      poll_registers();
    join_none
    env.route_insert(vrf, 1'b1, fhd_key_gen::random_addr(), 40, 'h6_1000);
    env.acl_insert(pair_rule(6), StatusOk);
    env.route_insert(vrf, 1'b0, fhd_key_gen::random_addr(), 20, 'h6_1001);
    env.acl_insert(pair_rule(7), StatusOk);
    env.acl_delete(pair_rule(0), StatusOk);
    env.host_insert(vrf, fhd_key_gen::random_addr(), 'h6_1002);
    env.acl_insert(pair_rule(8), StatusOk);
    env.route_insert(vrf, 1'b1, fhd_key_gen::random_addr(), 56, 'h6_1003);
    env.acl_insert(pair_rule(9), StatusOk);
    for (int i = 0; i < 4; i++)
      env.route_insert(vrf, $urandom_range(1), fhd_key_gen::random_addr(), $urandom_range(32),
                       'h6_1010 + i);
    target = first + at_command;
    while (env.scoreboard.received < target && waited < 100000) begin
      @(posedge env.sys.clk);
      waited++;
    end
    check(env.scoreboard.received >= target, $sformatf(
          "command %0d of the burst never received", at_command));
    env.cycles(offset);

    // Let the last polled read finish, so that the reset meets only its own read
    polling = 1'b0;
    while (!poll_stopped) @(posedge env.sys.clk);
    progress($sformatf(
             "one-cycle reset %0d cycles after command %0d: %0d of %0d commands completed, %0d keys in flight, read state %0d",
             offset,
             at_command,
             env.scoreboard.completed,
             env.scoreboard.commands.size(),
             env.scoreboard.pending.size(),
             read_state
             ));
    check(env.scoreboard.completed < env.scoreboard.commands.size(),
          "no command in flight at the reset");
    check(env.scoreboard.pending.size() > 0, "no key in flight at the reset");
    check(env.scoreboard.stash_used >= 2, "no stash entry live at the reset");
    reset_one_cycle(read_state, RegStashUsed, first_data);
    check(first_data == 0, $sformatf(
          "STASH_USED read in the first cycle after the reset returns %0d", first_data));
  endtask

  // Routes, host route and tuple 1 empty, then the same commands succeed again
  task check_tables_empty();
    int free_words[PoolCount];
    foreach (probes[i]) expect_miss(probes[i]);
    settle();
    check_pair_empty("under traffic");
    env.tuple_mask(1, 1'b1, 1'b0, tuple1_mask, StatusOk);
    env.acl_delete(tuple1_rules[0], StatusNotFound);
    env.route_insert(vrf, 1'b0, addr, 16, 'h6_2016, StatusOk);
    env.route_insert(vrf, 1'b1, addr, 66, 'h6_2066, StatusOk);
    env.host_insert(vrf, addr, 'h6_2128, StatusOk);
    foreach (probes[i]) probe(probes[i]);
    env.wait_released();
    env.check_pools(free_words);
    step("routes, host route and tuple 1 empty after the reset");
  endtask

  task run();
    int at_commands[3] = '{4, 5, 9};
    int offsets[3] = '{3, 8, 21};
    watch();
    pair_base = make_rule(0, 1'b0, -1, -1, 700, 10);
    for (int round = 0; round < 3; round++) begin
      vrf = 40 + round;
      probes.delete();
      progress($sformatf("round %0d: load tables in VRF %0d", round, vrf));
      load();
      traffic_and_reset(at_commands[round], offsets[round], 1 + round % 2);
      check_cleared_registers(1'b0, "during the sweep");
      wait_sweep();
      check_cleared_registers(1'b1, "after the sweep");
      env.check_counters();
      check_tables_empty();

      // Clear the tables with an ordinary reset before the next round
      env.reset_dut(16);
      expected.delete();
      completions.delete();
    end

    progress("normal service after the one-cycle resets");
    vrf = 50;
    probes.delete();
    load();
    env.start_traffic();
    env.cycles(3000);
    env.stop_traffic();
    after("done");
  endtask
endclass

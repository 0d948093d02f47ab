// Backpressure and reset tests

class fhd_test_backpressure extends fhd_directed_base;
  function new(string name = "backpressure");
    super.new(name);
  endfunction

  // One command of a mix that leaves most of them quick
  task mixed_command(int index);
    int pick = $urandom_range(5);
    case (pick)
      0, 1:
      env.route_insert($urandom_range(3), $urandom_range(1), fhd_key_gen::random_addr(),
                       $urandom_range(32), 20'(index));
      2: env.host_insert($urandom_range(3), fhd_key_gen::random_addr(), 20'(index));
      3: begin
        acl_rule r = make_rule(
            0, 1'b0, ($urandom_range(1) == 0) ? -1 : $urandom_range(7), -1, index, $urandom_range(7)
        );
        r.proto = 8'($urandom_range(3));
        env.acl_insert(r);
      end
      4:
      env.range_write($urandom_range(7), $urandom_range(1), $urandom_range(1000), $urandom_range(
                      2000));
      default: env.nop(StatusOk);
    endcase
  endtask

  task run();
    acl_mask m = no_mask();
    int sent;
    int run_length;
    int completed;
    bit stalled;
    int percents[3] = '{30, 70, 95};
    watch();
    env.key_generator.vrfs = '{0, 1, 2, 3};
    m.proto = '1;
    m.dst = {96'h0, 32'hff00_0000};
    env.tuple_mask(0, 1'b1, 1'b0, m, StatusOk);
    settle();

    // Completions held back until the command stream stalls
    progress("m_cpl_tready held low");
    completed = env.scoreboard.completed;
    env.set_cpl_backpressure(100);
    env.cycles(2);
    env.start_traffic();
    for (sent = 0; sent < 48; sent++) env.nop(StatusOk);
    for (int i = 0; i < 64; i++) begin
      mixed_command(i);
      sent++;
    end
    run_length = 0;
    stalled = 1'b0;
    for (int cycle = 0; cycle < 200000 && !stalled; cycle++) begin
      @(posedge env.sys.clk);
      if (env.cmd.tvalid && !env.cmd.tready) run_length++;
      else run_length = 0;
      if (run_length >= 2000) stalled = 1'b1;
      if (!env.cmd_driver.busy()) break;
    end
    check(stalled, $sformatf(
          "s_cmd_tready never stayed low, %0d of %0d packets taken", env.scoreboard.received, sent
          ));
    check(env.scoreboard.completed == completed, $sformatf(
          "%0d completions taken with m_cpl_tready low", env.scoreboard.completed - completed));
    check(env.cpl.tvalid, "no completion presented while the stream is stalled");
    progress($sformatf("stalled after %0d of %0d packets", env.scoreboard.received, sent));

    // Release and drain
    env.set_cpl_backpressure(0);
    env.stop_traffic();
    step("released, every completion in order");

    // Random backpressure under traffic
    foreach (percents[i]) begin
      int percent = percents[i];
      progress($sformatf("completion backpressure %0d%% under traffic", percent));
      env.set_cpl_backpressure(percent);
      env.start_traffic();
      for (int n = 0; n < 80; n++) begin
        while (env.scoreboard.commands.size() - env.scoreboard.completed >= 8) env.cycles(1);
        mixed_command(1000 * (i + 1) + n);
      end
      env.stop_traffic();
      settle();
      env.set_cpl_backpressure(0);
      step($sformatf("backpressure %0d%% done", percent));
    end

    // Long holds and releases while commands flow
    progress("completion stream held and released in turn");
    env.start_traffic();
    for (int n = 0; n < 60; n++) mixed_command(5000 + n);
    for (int hold = 0; hold < 10; hold++) begin
      env.set_cpl_backpressure(100);
      env.cycles(1500);
      env.set_cpl_backpressure(0);
      env.cycles(200);
    end
    env.stop_traffic();
    step("done");
  endtask
endclass

class fhd_test_reset_traffic extends fhd_directed_base;
  longint released;
  longint read_done;
  bit [31:0] sweep_row;
  bit [31:0] status;
  bit [31:0] scratch;
  bit [31:0] scratch_written;
  longint release_cycle;
  bit [31:0] scratch_end;
  bit [31:0] scratch_end_read;
  bit end_access_done;

  function new(string name = "reset_traffic");
    super.new(name);
  endfunction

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

  // Tables of every kind, with keys that hit them
  task load(int vrf);
    acl_mask m = no_mask();
    acl_rule r;
    bit [127:0] addr = fhd_key_gen::random_addr();
    m.proto = '1;
    m.sport = '1;
    env.axil_write(RegScratch, 32'hc0de_0000 | 32'(vrf));
    env.tuple_mask(0, 1'b1, 1'b0, m, StatusOk);
    env.tuple_mask(2, 1'b1, 1'b1, m, StatusOk);
    env.range_write(5, 1'b0, 1000, 2000, StatusOk);
    env.route_insert(vrf, 1'b0, addr, 16, 'h9_0016, StatusOk);
    env.route_insert(vrf, 1'b1, addr, 48, 'h9_0048, StatusOk);
    env.route_insert(vrf, 1'b1, addr, 0, 'h9_0000, StatusOk);
    env.host_insert(vrf, addr, 'h9_0128, StatusOk);
    r = make_rule(0, 1'b0, 5, -1, 900, 1);
    env.acl_insert(r, StatusOk);
    probes.push_back(rule_key(r));
    r = make_rule(2, 1'b1, -1, -1, 901, 1);
    env.acl_insert(r, StatusOk);
    probes.push_back(rule_key(r));
    probes.push_back(v4_key(vrf, addr[31:0]));
    probes.push_back(v6_key(vrf, addr));
    probes.push_back(v6_key(vrf, addr ^ 1));
    probes.push_back(v6_key(vrf, ~addr));
  endtask

  // Assert reset with ports busy, then offer a key, a command and a register read while it is low
  task reset_hold(int hold, int vrf, bit on_result = 1'b0);
    @(posedge env.sys.clk);

    // Place the first reset cycle on the result of a key just taken
    if (on_result) begin
      while (!(env.key.key_valid && env.key.key_ready)) @(posedge env.sys.clk);
      repeat (LookupLatency - 1) @(posedge env.sys.clk);
    end
    env.sys.rst_n <= 1'b0;
    @(posedge env.sys.clk);
    env.stop_traffic();
    env.key_driver.flush();
    env.cmd_driver.flush();
    env.cmd_driver.gap_percent = 0;
    env.scoreboard.reset();
    env.set_cpl_backpressure(0);
    expected.delete();
    completions.delete();
    expect_miss(v4_key(vrf, 32'h0102_0304));
    env.nop(StatusOk);
    read_done = 0;
    scratch = '1;
    scratch_written = 32'h5eed_0000 | 32'(vrf);
    fork
      begin
        env.axil_read(RegSweepRow, sweep_row);
        read_done = env.sys.cycle;
        env.axil_read(RegStatus, status);
        env.axil_read(RegScratch, scratch);
        env.axil_write(RegScratch, scratch_written);
      end
    join_none
    if (hold > 1) repeat (hold - 1) @(posedge env.sys.clk);
    env.sys.rst_n <= 1'b1;
    release_cycle = env.sys.cycle;
  endtask

  // Present an AXI4-Lite write and read of SCRATCH in the first cycle after the sweep, timed from
  // the sweep length measured at the first reset
  task access_at_sweep_end();
    longint target = release_cycle + env.sweep_cycles;
    end_access_done = 1'b0;
    scratch_end = 32'h0e0d_0000 | 32'(release_cycle[15:0]);
    scratch_end_read = '0;
    fork
      begin
        while (env.sys.cycle < target - 2) @(posedge env.sys.clk);
        env.axil_driver.write_and_read(RegScratch, scratch_end, scratch_end_read);
        end_access_done = 1'b1;
      end
    join_none
  endtask

  // Check the first cycle each port can take a transfer after reset
  task release_and_sweep(bit wait_sweep);
    longint key_cycle = 0;
    longint cmd_cycle = 0;
    int stale = 0;
    bit key_offered;
    bit cmd_offered;
    bit axil_offered;
    @(posedge env.sys.clk);
    released = env.sys.cycle;
    if (!wait_sweep) return;
    access_at_sweep_end();

    // Watch every port until both streams have taken a transfer
    while ((key_cycle == 0 || cmd_cycle == 0) && env.sys.cycle - released < SweepRows + 2000) begin
      if (env.res.res_valid) stale++;
      if (key_cycle == 0 && env.key.key_ready) begin
        key_cycle = env.sys.cycle;
        key_offered = env.key.key_valid;
        axil_offered = env.axil.awvalid && env.axil.wvalid && env.axil.arvalid;
      end
      if (cmd_cycle == 0 && env.cmd.tready) begin
        cmd_cycle   = env.sys.cycle;
        cmd_offered = env.cmd.tvalid;
      end
      @(posedge env.sys.clk);
    end
    progress($sformatf(
             "key_ready after %0d cycles, s_cmd_tready after %0d, SWEEP_ROW %0d",
             key_cycle - released,
             cmd_cycle - released,
             sweep_row
             ));
    check(key_cycle - released >= SweepRows && key_cycle - released <= SweepRows + 16, $sformatf(
          "first key_ready %0d cycles after reset", key_cycle - released));
    check(cmd_cycle - released >= SweepRows && cmd_cycle - released <= SweepRows + 16, $sformatf(
          "first s_cmd_tready %0d cycles after reset", cmd_cycle - released));
    check(key_offered && cmd_offered, "key or command not offered in the first ready cycle");
    check(axil_offered, "AXI4-Lite write and read not presented in the first cycle after the sweep");
    while (!end_access_done && env.sys.cycle - key_cycle < 100) @(posedge env.sys.clk);
    check(end_access_done && scratch_end_read == scratch_end, $sformatf(
          "SCRATCH write and read in the first cycle after the sweep: read %0h, wrote %0h",
          scratch_end_read,
          scratch_end
          ));
    scratch_written = scratch_end;
    check(stale == 0, $sformatf("%0d results after reset before the first key", stale));
    check(read_done != 0 && read_done - released <= 12, $sformatf(
          "register read held over reset done %0d cycles after release", read_done - released));
    check(sweep_row < 64, $sformatf("SWEEP_ROW reads %0d right after reset", sweep_row));
    check(status[0] && !status[2], $sformatf("STATUS reads %0h during the sweep", status));
    check(scratch == 0, $sformatf("SCRATCH reads %0h after reset", scratch));
  endtask

  // Everything gone after the sweep
  task check_empty(string text);
    bit [31:0] data;
    settle();
    foreach (probes[i]) expect_miss(probes[i]);
    probes.delete();
    settle();
    env.check_counters();
    env.expect_register(RegStashUsed, 0, "STASH_USED");
    env.expect_register(RegStashHigh, 0, "STASH_HIGH");
    env.expect_register(RegLookupLo, 32'(env.scoreboard.lookups_since_clear), "LOOKUP_LO");
    env.axil_read(RegIrqStatus, data);
    check(data[2:0] == 3'b010, $sformatf("IRQ_STATUS reads %0h after reset", data));
    env.expect_register(RegIrqEnable, 0, "IRQ_ENABLE");
    env.expect_register(RegScratch, scratch_written, "SCRATCH");
    progress(text);
  endtask

  // Tuple masks and range checkers back to their reset values
  task check_cleared_config();
    acl_mask m = no_mask();
    acl_rule r = make_rule(0, 1'b0, -1, -1, 950, 1);
    key_item k;
    env.acl_insert(r, StatusBadTuple);
    m.proto = '1;
    env.tuple_mask(3, 1'b1, 1'b0, m, StatusOk);
    env.tuple_mask(3, 1'b0, 1'b0, m, StatusOk);
    env.tuple_mask(4, 1'b1, 1'b0, m, StatusOk);
    r = make_rule(4, 1'b0, 5, -1, 951, 1);
    r.proto = 99;
    env.acl_insert(r, StatusOk);
    settle();
    k = any_key(1, 1'b0);
    k.proto = 99;
    k.sport = 0;
    expect_acl(k, 1'b1, 951, action_of(951));
    k.sport = 1;
    expect_acl(k, 1'b0, 0, 0);
    k.sport = 1500;
    expect_acl(k, 1'b0, 0, 0);
    step("tuple masks and range checkers cleared");
  endtask

  task run();
    watch();

    // Reset under lookups at full rate and commands in flight
    progress("load tables, then reset under traffic");
    load(11);
    settle();
    env.set_cpl_backpressure(30);
    env.start_traffic();
    for (int i = 0; i < 12; i++)
      env.route_insert(11, $urandom_range(1), fhd_key_gen::random_addr(), $urandom_range(32), i);
    env.cycles(400);
    progress($sformatf(
             "reset with %0d of %0d commands completed",
             env.scoreboard.completed,
             env.scoreboard.commands.size()
             ));
    reset_hold(20, 11, 1'b1);
    release_and_sweep(1'b1);
    check_empty("tables empty after reset under traffic");
    check_cleared_config();

    // Reset in the middle of a command packet
    progress("reset in the middle of a command packet");
    load(12);
    settle();
    begin
      acl_rule r = make_rule(0, 1'b0, -1, -1, 960, 1);
      int beats = 0;
      env.cmd_driver.gap_percent = 50;
      env.start_traffic();
      env.acl_insert(r);
      probes.push_back(rule_key(r));
      for (int cycle = 0; cycle < 5000 && beats < 3; cycle++) begin
        @(posedge env.sys.clk);
        if (env.cmd.tvalid && env.cmd.tready) beats++;
      end
      check(beats == 3, $sformatf("only %0d beats of the packet taken", beats));
    end
    reset_hold(3, 12);
    release_and_sweep(1'b1);
    check_empty("tables empty after reset in a packet");

    // One-cycle reset while a command executes
    progress("one-cycle reset while a route insert executes");
    load(13);
    settle();
    begin
      bit [127:0] addr = fhd_key_gen::random_addr();
      int received = env.scoreboard.received;
      env.start_traffic();
      env.route_insert(13, 1'b1, addr, 66, 'h9_0066);
      probes.push_back(v6_key(13, addr ^ 1));
      for (int cycle = 0; cycle < 5000 && env.scoreboard.received == received; cycle++)
      @(posedge env.sys.clk);
      env.cycles(3);
    end
    reset_hold(1, 13);
    release_and_sweep(1'b1);
    check_empty("tables empty after a one-cycle reset");

    // Reset again during the sweep
    progress("reset during the sweep");
    load(14);
    settle();
    reset_hold(4, 14);
    release_and_sweep(1'b0);
    begin
      int taken = 0;
      repeat (3000) begin
        @(posedge env.sys.clk);
        if (env.key.key_valid && env.key.key_ready) taken++;
        if (env.cmd.tvalid && env.cmd.tready) taken++;
      end
      check(taken == 0, $sformatf("%0d transfers taken during the sweep", taken));
    end
    reset_hold(4, 14);
    release_and_sweep(1'b1);
    check_empty("tables empty after a reset during the sweep");

    // Normal service after all of it
    progress("tables reloaded under traffic");
    load(15);
    env.start_traffic();
    env.cycles(3000);
    env.stop_traffic();
    after("done");
  endtask
endclass

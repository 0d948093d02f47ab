// Register test

class fhd_test_registers extends fhd_test_base;
  function new(string name = "registers");
    super.new(name);
  endfunction

  task expect_irq(bit expected, string when);
    env.cycles(2);
    env.scoreboard.check(env.sys.irq === expected, $sformatf(
                         "irq is %0b %s, expected %0b", env.sys.irq, when, expected));
  endtask

  // Values after reset
  task check_reset_values();
    env.expect_register(RegId, IdValue, "ID");
    env.expect_register(RegVersion, VersionValue, "VERSION");
    env.expect_register(RegScratch, 0, "SCRATCH");
    env.expect_register(RegCtrl, 0, "CTRL");
    env.expect_register(RegStatus, 32'h4, "STATUS");
    env.expect_register(RegSweepRow, SweepRows, "SWEEP_ROW");
    env.expect_register(RegIrqStatus, 32'h1 << IrqSweep, "IRQ_STATUS");
    env.expect_register(RegIrqEnable, 0, "IRQ_ENABLE");
    env.expect_register(RegLookupLo, 0, "LOOKUP_LO");
    env.expect_register(RegLookupHi, 0, "LOOKUP_HI");
    env.expect_register(RegStashHigh, 0, "STASH_HIGH");
    env.check_counters();
    for (int p = 0; p < PoolCount; p++)
      env.expect_register(RegPoolFree + 12'(4 * p), PoolResetFree[p], $sformatf("POOL_FREE[%0d]", p));
    expect_irq(1'b0, "after reset");
  endtask

  // SCRATCH byte strobes
  task check_scratch();
    bit [31:0] expected = 32'h0;
    bit [31:0] data;
    for (int i = 0; i < 24; i++) begin
      bit [31:0] value = $urandom();
      bit [ 3:0] strobe = (i == 0) ? 4'hf : 4'($urandom());
      env.axil_write(RegScratch, value, strobe);
      for (int b = 0; b < 4; b++) if (strobe[b]) expected[8*b+:8] = value[8*b+:8];
      env.expect_register(RegScratch, expected, $sformatf("SCRATCH after strobe %04b", strobe));
    end

    // Write and read in one cycle, the write goes first
    expected = $urandom();
    env.axil_driver.write_and_read(RegScratch, expected, data);
    env.scoreboard.check(
        data == expected, $sformatf(
        "SCRATCH read in the cycle of its write returned %08h, expected %08h", data, expected));
  endtask

  // Read-only and unmapped addresses
  task check_read_only();
    bit [11:0] unmapped[$] = '{12'h04C, 12'h050, 12'h0FC, 12'h130, 12'h800, 12'hFFC};
    env.axil_write(RegId, 32'hffff_ffff);
    env.axil_write(RegVersion, 32'hffff_ffff);
    env.axil_write(RegRoutesV4, 32'h1234);
    env.axil_write(RegSweepRow, 32'h0);
    env.axil_write(RegPoolFree, 32'h0);
    env.expect_register(RegId, IdValue, "ID after a write");
    env.expect_register(RegVersion, VersionValue, "VERSION after a write");
    env.expect_register(RegRoutesV4, env.model.routes_v4, "ROUTES_V4 after a write");
    env.expect_register(RegSweepRow, SweepRows, "SWEEP_ROW after a write");
    env.expect_register(RegPoolFree, PoolResetFree[0], "POOL_FREE[0] after a write");
    foreach (unmapped[i]) begin
      env.axil_write(unmapped[i], $urandom());
      env.expect_register(unmapped[i], 0, $sformatf("unmapped %03h", unmapped[i]));
    end
  endtask

  // Lookup counter against accepted keys
  task check_lookups(int count);
    key_item k = '{default: 0};
    for (int i = 0; i < count; i++) begin
      k.tag = 8'(i);
      k.vrf = 10'($urandom());
      k.dst = fhd_key_gen::random_addr();
      env.lookup(k);
    end
    env.wait_quiet();
    env.expect_register(RegLookupLo, 32'(env.scoreboard.lookups_since_clear), "LOOKUP_LO");
    env.expect_register(RegLookupHi, 0, "LOOKUP_HI");
  endtask

  // Rules that share both bucket rows, so the fifth goes to the stash
  task fill_bucket();
    acl_mask m = '{default: 0};
    acl_rule r = '{default: 0};
    fhd_h3_ref::vector_t base;
    fhd_h3_ref::vector_t free;
    fhd_h3_ref::vector_t mask_vector;
    fhd_h3_ref::vector_q_t keys;
    m.vrf   = '1;
    m.src   = {96'h0, 32'hffff_ffff};
    m.dst   = {96'h0, 32'hffff_ffff};
    m.proto = '1;
    m.sport = '1;
    m.dport = '1;
    m.dscp  = '1;
    env.tuple_mask(4, 1'b1, 1'b0, m, StatusOk);
    r.tuple = 4;
    r.vrf = 10'd7;
    r.src = {96'h0, 32'hc0a8_0001};
    r.dst = {96'h0, 32'h0a00_0001};
    r.proto = 6;
    r.dport = 443;
    base = fhd_h3_ref::acl_key(r.vrf, r.src, r.dst, r.proto, r.sport, r.dport, r.dscp);
    mask_vector = fhd_h3_ref::acl_key(m.vrf, m.src, m.dst, m.proto, m.sport, m.dport, m.dscp);
    free = '0;
    free[37:22] = '1;
    free[205:174] = '1;
    keys = fhd_h3_ref::acl_collide(fhd_h3_ref::acl_masked(base, mask_vector, 1'b0), free, 6);
    foreach (keys[i]) begin
      r.sport = keys[i][37:22];
      r.src = {96'h0, keys[i][205:174]};
      r.rule_id = 14'(100 + i);
      r.rule_priority = 16'(i);
      r.action = 8'(i + 1);
      env.acl_insert(r);
    end
  endtask

  task run();
    bit [31:0] data;
    bit [63:0] beats[$];
    acl_mask m = '{default: 0};

    progress("reset values");
    check_reset_values();

    progress("SCRATCH and byte strobes");
    check_scratch();

    progress("read-only and unmapped addresses");
    check_read_only();

    progress("lookup counter");
    check_lookups(500);
    env.start_traffic();
    env.cycles(2000);
    env.stop_traffic();
    env.wait_quiet();
    env.expect_register(RegLookupLo, 32'(env.scoreboard.lookups_since_clear), "LOOKUP_LO");

    // Interrupt enable and clear, the sweep cause first
    progress("interrupts");
    env.axil_write(RegIrqEnable, 32'hffff_fff8);
    env.expect_register(RegIrqEnable, 0, "IRQ_ENABLE, only bits 2:0");
    expect_irq(1'b0, "with no cause enabled");
    env.axil_write(RegIrqEnable, 32'h1 << IrqSweep);
    expect_irq(1'b1, "with the sweep cause enabled");
    env.axil_write(RegIrqStatus, 32'h1 << IrqError);
    env.expect_register(RegIrqStatus, 32'h1 << IrqSweep, "IRQ_STATUS after clearing another bit");
    env.axil_write(RegIrqStatus, 32'h1 << IrqSweep);
    env.expect_register(RegIrqStatus, 0, "IRQ_STATUS after clearing the sweep bit");
    expect_irq(1'b0, "after the clear");

    // Error completions raise bit 0
    env.axil_write(RegIrqEnable, 32'h7);
    env.expect_register(RegIrqEnable, 32'h7, "IRQ_ENABLE");
    env.nop(StatusOk);
    env.wait_quiet();
    env.expect_register(RegIrqStatus, 0, "IRQ_STATUS after a NOP");
    expect_irq(1'b0, "after a NOP");
    beats = '{64'h0000_0000_0000_4207};
    env.raw_packet(beats, StatusBadOpcode);
    env.route_insert(5, 1'b0, 128'h0a00_0000, 40, 9, StatusBadLength);
    env.wait_quiet();
    env.expect_register(RegIrqStatus, 32'h1 << IrqError, "IRQ_STATUS after an error completion");
    expect_irq(1'b1, "after an error completion");
    env.axil_write(RegIrqEnable, 32'h6);
    expect_irq(1'b0, "with the error cause disabled");
    env.axil_write(RegIrqStatus, 32'h7);
    env.expect_register(RegIrqStatus, 0, "IRQ_STATUS after clearing every bit");

    // Table counters
    progress("occupancy and command counters");
    env.route_insert(5, 1'b0, 128'h0a00_0000, 8, 11, StatusOk);
    env.route_insert(5, 1'b0, 128'h0a80_0000, 9, 12, StatusOk);
    env.route_insert(5, 1'b0, 128'h0a80_0000, 9, 13, StatusExists);
    env.route_insert(5, 1'b1, 128'h2001_0db8 << 96, 32, 14, StatusOk);
    env.host_insert(5, (128'h2001_0db8 << 96) | 128'h1, 15, StatusOk);
    m.vrf = '1;
    env.tuple_mask(2, 1'b1, 1'b0, m, StatusOk);
    env.acl_insert('{tuple: 2, vrf: 5, rule_id: 1, rule_priority: 1, action: 1, default: 0},
                   StatusOk);
    env.cycles(20);
    env.expect_register(RegStatus, 32'h6, "STATUS with commands buffered");
    env.wait_quiet();
    env.check_counters();
    env.expect_register(RegStatus, 32'h4, "STATUS when idle");
    for (int p = 0; p < PoolCount; p++) begin
      env.axil_read(RegPoolFree + 12'(4 * p), data);
      env.scoreboard.check(data <= PoolResetFree[p], $sformatf("POOL_FREE[%0d] reads %0d", p, data));
    end
    env.axil_read(RegPoolFree + 12'(4 * 11), data);
    env.scoreboard.check(data < PoolResetFree[11], "POOL_FREE[11] below its reset value after route inserts");

    // Stash placement raises bit 2
    progress("stash");
    fill_bucket();
    env.wait_quiet();
    env.check_counters();
    env.axil_read(RegStashUsed, data);
    env.scoreboard.check(data >= 1, $sformatf("STASH_USED reads %0d after six colliding rules", data
                         ));
    env.expect_register(RegStashHigh, data, "STASH_HIGH");
    env.expect_register(RegIrqStatus, 32'(env.scoreboard.irq_expected),
                        "IRQ_STATUS after the stash");
    expect_irq(|(env.scoreboard.irq_expected & env.scoreboard.irq_enable),
               "after the stash inserts");

    // Counter clear
    progress("counter clear");
    env.axil_write(RegCtrl, 32'h1);
    env.expect_register(RegLookupLo, 0, "LOOKUP_LO after clear");
    env.expect_register(RegCmdCount, 0, "CMD_COUNT after clear");
    env.expect_register(RegCmdErrors, 0, "CMD_ERRORS after clear");
    env.expect_register(RegUpdateMax, 0, "UPDATE_MAX after clear");
    env.axil_read(RegStashUsed, data);
    env.expect_register(RegStashHigh, data, "STASH_HIGH after clear");
    env.expect_register(RegCtrl, 0, "CTRL");
    check_lookups(100);
    env.nop(StatusOk);
    env.wait_quiet();
    env.check_counters();
  endtask
endclass

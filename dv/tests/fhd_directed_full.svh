// Full bucket tests

class fhd_test_host_full extends fhd_directed_base;
  int stash_count;

  function new(string name = "host_full");
    super.new(name);
  endfunction

  // Rule fields back from a hash input
  static function acl_rule rule_from(acl_rule base, fhd_h3_ref::vector_t input_bits);
    acl_rule r = base;
    r.vrf   = input_bits[311:302];
    r.src   = input_bits[301:174];
    r.dst   = input_bits[173:46];
    r.proto = input_bits[45:38];
    r.sport = input_bits[37:22];
    r.dport = input_bits[21:6];
    r.dscp  = input_bits[5:0];
    return r;
  endfunction

  static function fhd_h3_ref::vector_t rule_input(acl_rule r, acl_mask m);
    return fhd_h3_ref::acl_masked(
        fhd_h3_ref::acl_key(
            r.vrf, r.src, r.dst, r.proto, r.sport, r.dport, r.dscp
        ),
        fhd_h3_ref::acl_key(
            m.vrf, m.src, m.dst, m.proto, m.sport, m.dport, m.dscp
        ),
        r.v6
    );
  endfunction

  // Rows a rule or host route lands on, as one number per way
  static function bit [31:0] acl_rows(acl_rule r, acl_mask m);
    fhd_h3_ref::vector_t input_bits = rule_input(r, m);
    return {16'(fhd_h3_ref::acl_row(input_bits, 0)), 16'(fhd_h3_ref::acl_row(input_bits, 1))};
  endfunction

  static function bit [31:0] host_rows(int vrf, bit [127:0] addr);
    return {
      16'(fhd_h3_ref::host_row(10'(vrf), addr, 0)), 16'(fhd_h3_ref::host_row(10'(vrf), addr, 1))
    };
  endfunction

  // Insert rules whose rows all collide, checking where each one lands
  task fill_rules(acl_rule base, acl_mask m, fhd_h3_ref::vector_t free, int count, int first_id);
    fhd_h3_ref::vector_q_t inputs;
    fhd_h3_ref::vector_t base_input = rule_input(base, m);
    int row0 = fhd_h3_ref::acl_row(base_input, 0);
    int row1 = fhd_h3_ref::acl_row(base_input, 1);
    acl_rule rules[$];
    inputs = fhd_h3_ref::acl_collide(base_input, free, count);
    check(inputs.size() == count, $sformatf("only %0d colliding rule keys", inputs.size()));
    progress($sformatf(
             "%0d %s rules on rows %0d and %0d of tuple %0d",
             inputs.size(),
             base.v6 ? "IPv6" : "IPv4",
             row0,
             row1,
             base.tuple
             ));
    foreach (inputs[i]) begin
      acl_rule r = rule_from(base, inputs[i]);
      int status;
      bit stash;
      check(acl_rows(r, m) == {16'(row0), 16'(row1)}, $sformatf(
            "hash reference: rule %0d does not collide", i));
      r.rule_id = 14'(first_id + i);
      r.action = action_of(first_id + i);
      stash = i >= 4;
      status = (i < 4 || stash_count < 64) ? StatusOk : StatusTableFull;
      env.acl_insert(r, status);
      settle();
      check(status == StatusOk || last_moves() == 0, $sformatf(
            "refused rule %0d reports %0d moves", i, last_moves()));
      if (status == StatusOk) begin
        rules.push_back(r);
        if (stash) stash_count++;
        check(last_stash() == stash, $sformatf(
              "rule %0d on full rows: stash bit %0d, expected %0d", i, last_stash(), stash));
      end
      expect_acl(rule_key(r), status == StatusOk, (status == StatusOk) ? first_id + i : 0,
                 (status == StatusOk) ? action_of(first_id + i) : 0);
    end
    settle();
    foreach (rules[i]) expect_acl(rule_key(rules[i]), 1'b1, rules[i].rule_id, rules[i].action);
    env.expect_register(RegStashUsed, stash_count, "STASH_USED");
  endtask

  task run();
    bit [127:0] base = fhd_key_gen::random_addr();
    fhd_h3_ref::vector_q_t hosts;
    fhd_h3_ref::vector_q_t partial;
    fhd_h3_ref::vector_t free = '0;
    bit [127:0] addr;
    int vrf = 9;
    int row0;
    int row1;
    bit [31:0] rows;
    acl_mask m;
    acl_rule r;
    watch();

    // Six host routes on the same two rows
    hosts = fhd_h3_ref::host_collide(10'(vrf), base, 6);
    row0  = fhd_h3_ref::host_row(10'(vrf), base, 0);
    row1  = fhd_h3_ref::host_row(10'(vrf), base, 1);
    progress($sformatf("host routes on row %0d of way 0 and row %0d of way 1", row0, row1));
    check(hosts.size() == 6, $sformatf("only %0d colliding host addresses", hosts.size()));
    foreach (hosts[i]) begin
      addr = hosts[i][127:0];
      check(host_rows(vrf, addr) == {16'(row0), 16'(row1)}, $sformatf(
            "hash reference: host %0d does not collide", i));
      probes.push_back(v6_key(vrf, addr));
    end
    for (int i = 0; i < 4; i++) begin
      env.host_insert(vrf, hosts[i][127:0], 'ha_0000 + i, StatusOk);
      after($sformatf("host route %0d of 4 on full rows", i + 1));
    end
    env.host_insert(vrf, hosts[4][127:0], 'ha_0004, StatusTableFull);
    after("fifth host route refused");
    check(last_moves() == 0, $sformatf("refused host route reports %0d moves", last_moves()));
    env.host_insert(vrf, hosts[5][127:0], 'ha_0005, StatusTableFull);
    env.host_insert(vrf, hosts[1][127:0], 'ha_0006, StatusExists);
    after("sixth refused, duplicate still EXISTS");
    for (int i = 0; i < 6; i++)
      expect_route(v6_key(vrf, hosts[i][127:0]), i < 4, i < 4, (i < 4) ? 'ha_0000 + i : 0);
    env.expect_register(RegHostRoutes, 4, "HOST_ROUTES");
    step("four host routes hit, two miss");

    // Hosts that share only one row still find a place
    free[127:0] = '1;
    for (int way = 0; way < 2; way++) begin
      partial =
          fhd_h3_ref::collide(2 + way, 2 + way, fhd_h3_ref::host_key(10'(vrf), base), free, 64);
      foreach (partial[i]) begin
        addr = partial[i][127:0];
        if (fhd_h3_ref::host_row(10'(vrf), addr, 1 - way) == ((way == 1) ? row0 : row1)) continue;
        if (fhd_h3_ref::host_row(10'(vrf), addr, way) != ((way == 1) ? row1 : row0)) continue;
        progress($sformatf("host route sharing only way %0d row", way));
        env.host_insert(vrf, addr, 'ha_0010 + way, StatusOk);
        probes.push_back(v6_key(vrf, addr));
        after($sformatf("host route on way %0d full row placed", way));
        break;
      end
    end

    // Same addresses in another VRF land elsewhere
    for (int i = 4; i < 6; i++) begin
      addr = hosts[i][127:0];
      rows = host_rows(vrf + 1, addr);
      if (rows[31:16] == 16'(row0) || rows[15:0] == 16'(row1)) continue;
      env.host_insert(vrf + 1, addr, 'ha_0020 + i, StatusOk);
      probes.push_back(v6_key(vrf + 1, addr));
    end
    env.route_insert(vrf, 1'b1, hosts[4][127:0], 64, 'ha_0064, StatusOk);
    after("other VRF and covering /64");
    expect_route(v6_key(vrf, hosts[4][127:0]), 1'b1, 1'b0, 'ha_0064);
    expect_route(v6_key(vrf, hosts[0][127:0]), 1'b1, 1'b1, 'ha_0000);
    step("host table checked");

    // IPv6 rules on full rows spill to the stash
    m = no_mask();
    m.proto = '1;
    m.src = '1;
    m.dst = '1;
    env.tuple_mask(2, 1'b1, 1'b1, m, StatusOk);
    settle();
    r = make_rule(2, 1'b1, -1, -1, 0, 10);
    free = '0;
    free[173:46] = '1;
    fill_rules(r, m, free, 6, 2000);
    step("IPv6 rules checked");

    // IPv4 rules until the stash is full
    m = no_mask();
    m.vrf = '1;
    m.src = {96'h0, 32'hffff_ffff};
    m.dst = {96'h0, 32'hffff_ffff};
    m.proto = '1;
    m.sport = '1;
    m.dport = '1;
    m.dscp = '1;
    env.tuple_mask(0, 1'b1, 1'b0, m, StatusOk);
    settle();
    r = make_rule(0, 1'b0, -1, -1, 0, 20);
    r.src[127:32] = '0;
    r.dst[127:32] = '0;
    free = '0;
    free[205:174] = '1;
    free[77:46] = '1;
    free[37:6] = '1;
    fill_rules(r, m, free, 4 + (64 - stash_count) + 2, 3000);
    env.expect_register(RegStashHigh, 64, "STASH_HIGH");
    step("stash full");

    // Duplicates and other rows with the stash full
    progress("duplicate and free-row rules with the stash full");
    begin
      fhd_h3_ref::vector_q_t inputs = fhd_h3_ref::acl_collide(rule_input(r, m), free, 10);
      bit [31:0] full_rows = acl_rows(r, m);
      acl_rule other = r;
      env.acl_insert(rule_from(r, inputs[9]), StatusExists);
      for (int i = 0; i < 32; i++) begin
        other.dst[31:0] = $urandom();
        rows = acl_rows(other, m);
        if (rows[31:16] != full_rows[31:16] && rows[15:0] != full_rows[15:0]) break;
      end
      other.rule_id = 3999;
      other.action  = action_of(3999);
      env.acl_insert(other, StatusOk);
      settle();
      check(!last_stash(), "rule on free rows went to the stash");
      expect_acl(rule_key(other), 1'b1, 3999, action_of(3999));
    end
    step("done");
  endtask
endclass

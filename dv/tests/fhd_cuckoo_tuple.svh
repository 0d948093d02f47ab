// Tuple mask changes with rules in place

class fhd_test_tuple_change extends fhd_cuckoo_base;
  acl_rule held[TupleCount][$];

  function new(string name = "tuple_change");
    super.new(name);
  endfunction

  // Draw a rule near a few prefixes
  function acl_rule tuple_rule(int tuple, bit v6);
    acl_rule r = random_rule(tuple, v6);
    r.proto = 8'(6 + 11 * $urandom_range(1));
    if (!v6) r.dst[31:16] = 16'h0a00 + 16'($urandom_range(3));
    else r.dst[127:96] = 32'h2001_0db8 + 32'($urandom_range(3));
    return r;
  endfunction

  task insert_rules(int tuple, bit v6, int count);
    for (int i = 0; i < count; i++) begin
      acl_rule r = tuple_rule(tuple, v6);
      throttle();
      env.acl_insert(r, StatusOk);
      held[tuple].push_back(r);
    end
    env.wait_quiet();
  endtask

  task delete_rules(int tuple, int keep = 0);
    while (held[tuple].size() > keep) begin
      throttle();
      env.acl_delete(held[tuple].pop_front(), StatusOk);
    end
    env.wait_quiet();
  endtask

  // Send one TUPLE_MASK
  task mask(int tuple, bit enable, bit v6, acl_mask m, int status, string text);
    env.tuple_mask(tuple, enable, v6, m, status);
    env.wait_quiet();
    progress($sformatf("tuple %0d %s: %s", tuple, text, status_name(status)));
  endtask

  // Compare counters while idle
  task counters();
    env.stop_traffic();
    settle();
    env.check_counters();
    env.start_traffic();
  endtask

  static function acl_mask v4_mask(int variant);
    acl_mask m = '{default: 0};
    m.vrf   = '1;
    m.proto = '1;
    m.dst   = {96'h0, 32'hffff_ff00};
    m.sport = (variant == 0) ? 16'h0 : 16'hff00;
    m.dport = (variant == 0) ? 16'hffff : 16'h0;
    return m;
  endfunction

  static function acl_mask v6_mask(int variant);
    acl_mask m = '{default: 0};
    m.vrf   = '1;
    m.proto = '1;
    m.dst   = fhd_model::prefix_mask(1'b1, (variant == 0) ? 64 : 48);
    m.src   = (variant == 0) ? fhd_model::prefix_mask(1'b1, 32) : '0;
    m.dscp  = (variant == 0) ? 6'h0 : 6'h3f;
    return m;
  endfunction

  task run();
    watch();
    env.key_generator.route_weight = 0;
    env.key_generator.host_weight  = 0;
    env.key_generator.rule_weight  = 85;
    env.set_cpl_backpressure(10);
    env.start_traffic();

    // Change IPv4 tuple 4
    progress("IPv4 tuple 4 under lookups at every ready cycle");
    mask(4, 1'b1, 1'b0, v4_mask(0), StatusOk, "configured");
    insert_rules(4, 1'b0, 60);
    mask(4, 1'b1, 1'b0, v4_mask(1), StatusTupleBusy, "new IPv4 mask with 60 rules");
    mask(4, 1'b0, 1'b0, v4_mask(1), StatusTupleBusy, "removal with 60 rules");
    mask(4, 1'b1, 1'b1, v6_mask(0), StatusTupleBusy, "IPv6 mask with 60 rules");
    delete_rules(4, 1);
    mask(4, 1'b1, 1'b0, v4_mask(1), StatusTupleBusy, "new IPv4 mask with one rule left");
    delete_rules(4);
    mask(4, 1'b1, 1'b0, v4_mask(1), StatusOk, "new IPv4 mask once empty");
    insert_rules(4, 1'b0, 60);
    env.cycles(2000);
    counters();

    // Remove IPv6 tuple 6, reuse tuple 7
    progress("IPv6 tuple 6 removed, tuple 7 reuses its memory");
    mask(6, 1'b1, 1'b1, v6_mask(1), StatusOk, "configured for IPv6");
    insert_rules(6, 1'b1, 80);
    mask(6, 1'b0, 1'b0, v6_mask(1), StatusTupleBusy, "removal with 80 rules");
    delete_rules(6);
    mask(6, 1'b0, 1'b0, v6_mask(1), StatusOk, "removed");
    mask(7, 1'b1, 1'b0, v4_mask(0), StatusOk, "configured for IPv4 right after");
    insert_rules(7, 1'b0, 80);
    mask(6, 1'b1, 1'b0, v4_mask(1), StatusOk, "configured for IPv4");
    insert_rules(6, 1'b0, 80);
    env.cycles(2000);
    counters();

    // Turn IPv6 tuple 0 into IPv4 and back
    progress("IPv6 tuple 0 changed to IPv4, then tuple 1 takes rules");
    mask(0, 1'b1, 1'b1, v6_mask(0), StatusOk, "configured for IPv6");
    insert_rules(0, 1'b1, 40);
    mask(0, 1'b1, 1'b0, v4_mask(0), StatusTupleBusy, "IPv4 mask with 40 IPv6 rules");
    mask(1, 1'b1, 1'b0, v4_mask(0), StatusBadTuple, "partner while tuple 0 is IPv6");
    delete_rules(0);
    mask(0, 1'b1, 1'b1, v6_mask(1), StatusOk, "new IPv6 mask once empty");
    mask(1, 1'b1, 1'b0, v4_mask(0), StatusBadTuple, "partner still claimed");
    insert_rules(0, 1'b1, 40);
    delete_rules(0);
    mask(0, 1'b1, 1'b0, v4_mask(0), StatusOk, "changed to IPv4");
    mask(1, 1'b1, 1'b0, v4_mask(1), StatusOk, "partner released, configured for IPv4");
    insert_rules(1, 1'b0, 60);
    insert_rules(0, 1'b0, 30);
    mask(0, 1'b1, 1'b1, v6_mask(0), StatusTupleBusy, "IPv6 mask with rules in both tuples");
    delete_rules(0);
    mask(0, 1'b1, 1'b1, v6_mask(0), StatusTupleBusy, "IPv6 mask while tuple 1 holds rules");
    delete_rules(1);
    mask(0, 1'b1, 1'b1, v6_mask(0), StatusTupleBusy, "IPv6 mask while tuple 1 is configured");
    mask(1, 1'b0, 1'b0, v4_mask(0), StatusOk, "removed");
    mask(0, 1'b1, 1'b1, v6_mask(0), StatusOk, "IPv6 mask again");
    insert_rules(0, 1'b1, 60);
    env.cycles(3000);
    env.stop_traffic();
    step("done");
  endtask
endclass

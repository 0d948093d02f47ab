// Cuckoo paths of chosen length

class fhd_test_cov_cuckoo extends fhd_cuckoo_base;
  bit used_rows[2][int];
  int host_vrf = 77;

  function new(string name = "cov_cuckoo");
    super.new(name);
  endfunction

  // Pick a row of a way that no chain uses yet
  function int fresh_row(bit host, int way);
    int rows = host ? 10240 : 320;
    int row;
    do row = $urandom_range(rows - 1); while (used_rows[way].exists(row));
    used_rows[way][row] = 1'b1;
    return row;
  endfunction

  function fhd_h3_ref::vector_t one_steer(bit host, int keep_way, fhd_h3_ref::vector_t base,
                                          fhd_h3_ref::vector_t free, int target, int count,
                                          ref fhd_h3_ref::vector_q_t found);
    found = steer(host, keep_way, base, free, target, -1, count);
    check(found.size() == count, $sformatf(
          "only %0d of %0d keys steered to row %0d of way %0d",
          found.size(),
          count,
          target,
          1 - keep_way
          ));
    return (found.size() > 0) ? found[0] : base;
  endfunction

  // Send one insert and return its completion
  task insert(bit host, int tuple, fhd_h3_ref::vector_t key, acl_rule base, int status,
              output bit [63:0] done);
    bit [7:0] tag = env.next_tag;
    if (host) begin
      env.host_insert(host_vrf, key[127:0], 'h5_0000 + next_id, status);
    end else begin
      acl_rule r = rule_from(base, key);
      r.tuple   = tuple;
      r.rule_id = 14'(next_id);
      r.action  = action_of(next_id);
      env.acl_insert(r, status);
    end
    next_id++;
    settle();
    done = completion_of(tag, host ? OpHostInsert : OpAclInsert);
    look_up(host, tuple, key, base);
  endtask

  // Look up one entry, checked by the scoreboard
  task look_up(bit host, int tuple, fhd_h3_ref::vector_t key, acl_rule base);
    if (host) begin
      probe(v6_key(host_vrf, key[127:0]));
    end else begin
      acl_rule r = rule_from(base, key);
      r.tuple = tuple;
      probe_rule(r);
    end
  endtask

  task remove(bit host, int tuple, fhd_h3_ref::vector_t key, acl_rule base);
    if (host) begin
      env.host_delete(host_vrf, key[127:0], StatusOk);
    end else begin
      acl_rule r = rule_from(base, key);
      r.tuple = tuple;
      env.acl_delete(r, StatusOk);
    end
    settle();
  endtask

  // Build buckets X0 .. XN, N = moves + 1, where the rules of XK can only move on to XK+1 and only
  // XN has a free slot, then insert a rule whose two buckets are X0 and X1.
  task chain(bit host, int tuple, int moves);
    fhd_h3_ref::vector_q_t pairs[$];
    fhd_h3_ref::vector_q_t found;
    fhd_h3_ref::vector_t free = '0;
    fhd_h3_ref::vector_t current;
    acl_rule base = random_rule(tuple, 1'b0);
    string kind = "ACL";
    int last = moves + 1;
    bit [63:0] done;
    int placed;

    if (host) begin
      kind = "host";
      free[127:0] = '1;
      current = fhd_h3_ref::host_key(10'(host_vrf), fhd_key_gen::random_addr());
    end else begin
      free[205:174] = '1;
      free[77:46] = '1;
      free[37:6] = '1;
      env.tuple_mask(tuple, 1'b1, 1'b0, full_mask(1'b0), StatusOk);
      current = rule_input(base, full_mask(1'b0));
    end
    used_rows[0][input_row(host, 0, current)] = 1'b1;
    used_rows[1][input_row(host, 1, current)] = 1'b1;

    // Three rules on X0 and X1, then two on each later pair, four on the last
    current = one_steer(host, 0, current, free, input_row(host, 1, current), 3, found);
    pairs.push_back(found);
    for (int k = 1; k < last; k++) begin
      int keep = k % 2;
      current = one_steer(host, keep, current, free, fresh_row(host, 1 - keep),
                          (k == last - 1) ? 4 : 2, found);
      pairs.push_back(found);
    end
    if (pairs[$].size() < 4) return;
    foreach (pairs[k]) if (pairs[k].size() < 2) return;

    // Fill XN-1 and leave one rule in XN, so that XN keeps a free slot
    for (int n = 0; n < 4; n++) begin
      insert(host, tuple, pairs[$][n], base, StatusOk, done);
      placed += int'(done[54:49]);
    end
    remove(host, tuple, pairs[$][(last%2==0)?0 : 1], base);

    // Fill the chain back to X0
    for (int k = last - 2; k >= 0; k--)
      for (int n = 0; n < 2; n++) begin
        insert(host, tuple, pairs[k][n], base, StatusOk, done);
        placed += int'(done[54:49]);
      end
    check(placed == 0, $sformatf("%0d moves while the chain was filled", placed));

    // The third rule on X0 and X1 moves the whole chain, then every entry must still be found
    insert(host, tuple, pairs[0][2], base, StatusOk, done);
    check(!done[48] && int'(done[54:49]) == moves, $sformatf(
          "%s insert on a chain of %0d buckets: completion %016h, expected %0d moves",
          kind,
          last + 1,
          done,
          moves
          ));
    progress($sformatf("%s insert made %0d moves, expected %0d", kind, int'(done[54:49]), moves));
    foreach (pairs[k])
      foreach (pairs[k][n])
        if (k != last - 1 || n != ((last % 2 == 0) ? 0 : 1))
          look_up(host, tuple, pairs[k][n], base);
    step($sformatf("%s chain of %0d moves", kind, moves));
  endtask

  task run();
    int lengths[$] = '{1, 4, 16, 32};
    watch();
    env.route_insert(host_vrf, 1'b1, 128'h0, 0, 'h5_ffff, StatusOk);
    foreach (lengths[i]) begin
      progress($sformatf("ACL chain for %0d moves in tuple %0d", lengths[i], i));
      chain(1'b0, i, lengths[i]);
    end
    used_rows[0].delete();
    used_rows[1].delete();
    foreach (lengths[i]) begin
      progress($sformatf("host chain for %0d moves", lengths[i]));
      chain(1'b1, 0, lengths[i]);
    end
  endtask
endclass

// Stash occupancy read at every count

class fhd_test_cov_stash extends fhd_cuckoo_base;
  function new(string name = "cov_stash");
    super.new(name);
  endfunction

  // Insert one rule and return its completion
  task insert_rule(acl_rule r, int status, output bit [63:0] done);
    bit [7:0] tag = env.next_tag;
    env.acl_insert(r, status);
    settle();
    done = completion_of(tag, OpAclInsert);
  endtask

  task expect_stash(int count);
    int used;
    read_register(RegStashUsed, used);
    check(used == count, $sformatf("STASH_USED reads %0d, expected %0d", used, count));
  endtask

  task run();
    fhd_h3_ref::vector_q_t bases;
    fhd_h3_ref::vector_q_t keys[4];
    fhd_h3_ref::vector_t free = '0;
    acl_mask m = full_mask(1'b0);
    acl_rule base = random_rule(0, 1'b0);
    acl_rule stashed[$];
    bit [63:0] done;
    watch();

    // Find four buckets that only feed each other
    env.tuple_mask(0, 1'b1, 1'b0, m, StatusOk);
    free[205:174] = '1;
    free[77:46] = '1;
    free[37:6] = '1;
    bases = closed_bases(1'b0, rule_input(base, m), free);
    check(bases.size() == 4, "no closed set of ACL rows found");
    if (bases.size() != 4) return;
    foreach (bases[i]) keys[i] = fhd_h3_ref::acl_collide(bases[i], free, 20);
    expect_stash(0);

    // Fill the buckets, then the stash one rule at a time
    progress("eight rules fill the four buckets");
    for (int i = 0; i < 8; i++) begin
      acl_rule r = rule_from(base, keys[i/2][i%2]);
      r.rule_id = 14'(next_id);
      r.action  = action_of(next_id);
      next_id++;
      insert_rule(r, StatusOk, done);
    end
    expect_stash(0);
    progress("64 rules into the stash, STASH_USED read after each");
    for (int i = 0; i < 64; i++) begin
      acl_rule r = rule_from(base, keys[i%4][2+i/4]);
      r.rule_id = 14'(next_id);
      r.action  = action_of(next_id);
      next_id++;
      insert_rule(r, StatusOk, done);
      check(done[48], $sformatf("rule %0d of the closed set not in the stash", 9 + i));
      stashed.push_back(r);
      expect_stash(i + 1);
    end
    foreach (stashed[i]) if (i % 8 == 0) probe_rule(stashed[i]);
    step("stash full");

    // Empty the stash again
    progress("stash rules deleted, STASH_USED read after each");
    for (int i = 63; i >= 0; i--) begin
      env.acl_delete(stashed[i], StatusOk);
      settle();
      expect_stash(i);
    end
    step("stash empty");
  endtask
endclass

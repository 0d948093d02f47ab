// Route tests checked after every command

class fhd_route_step_base extends fhd_route_base;
  int update_limit = 2000;
  key_item probe_keys[$];
  int steps;
  int longest;
  string longest_text;

  function new(string name);
    super.new(name);
  endfunction

  // IPv6 address with bits [127:86] of a /42 and six bits below it
  static function bit [127:0] slash48(bit [127:0] slash42, int child);
    bit [127:0] addr = slash42;
    addr[85:80] = 6'(child);
    return addr;
  endfunction

  // Keys at the edges of a prefix, one either side of it and one inside
  function void add_prefix_keys(int vrf, bit v6, bit [127:0] prefix, int length);
    bit [127:0] ones = v6 ? '1 : {96'h0, 32'hffff_ffff};
    bit [127:0] keep = fhd_model::prefix_mask(v6, length);
    bit [127:0] first = prefix & keep;
    bit [127:0] last = first | (ones & ~keep);
    probe_keys.push_back(make_key(vrf, v6, first));
    probe_keys.push_back(make_key(vrf, v6, last));
    probe_keys.push_back(make_key(vrf, v6, first - 1));
    probe_keys.push_back(make_key(vrf, v6, last + 1));
    probe_keys.push_back(make_key(vrf, v6, address_in(v6, prefix, length)));
  endfunction

  // Keep every probe key in the flood
  task flood_probes();
    start_flood(probe_keys);
  endtask

  // Look up every probe key once more
  task probe_all();
    foreach (probe_keys[i]) begin
      key_item k = probe_keys[i];
      k.tag = next_tag++;
      env.lookup(k);
    end
  endtask

  // Pools after release and the occupancy counts, while lookups go on
  task compare_model();
    while (env.scoreboard.presented.size() > 0 && env.sys.cycle - env.scoreboard.presented[$] < 64)
      @(posedge env.sys.clk);
    scan_no_space();
    env.check_pools(free_words);
    pool_checks++;
    env.check_route_counts();
  endtask

  // One route command, then its update time, the probes and the model
  task step(bit [7:0] opcode, int vrf, bit v6, bit [127:0] addr, int length, int next_hop,
            int expect_status, bit probe = 1'b1);
    int index;
    int taken;
    case (opcode)
      OpRouteInsert:
      env.route_insert(vrf, v6, with_junk(v6, addr, length), length, next_hop, expect_status);
      OpRouteReplace:
      env.route_replace(vrf, v6, with_junk(v6, addr, length), length, next_hop, expect_status);
      default: env.route_delete(vrf, v6, with_junk(v6, addr, length), length, expect_status);
    endcase
    index = env.last_command();
    wait_commands();
    taken = env.update_time(index);
    steps++;
    if (taken > longest) begin
      longest = taken;
      longest_text = env.scoreboard.commands[index-1].describe();
    end
    check(taken <= update_limit, $sformatf(
          "%s took %0d cycles, over the %0d-cycle limit",
          env.scoreboard.commands[index-1].describe(),
          taken,
          update_limit
          ));
    if (probe) probe_all();
    compare_model();
  endtask

  task insert(int vrf, bit v6, bit [127:0] addr, int length, int next_hop,
              int expect_status = StatusOk);
    step(OpRouteInsert, vrf, v6, addr, length, next_hop, expect_status);
  endtask

  task replace(int vrf, bit v6, bit [127:0] addr, int length, int next_hop,
               int expect_status = StatusOk);
    step(OpRouteReplace, vrf, v6, addr, length, next_hop, expect_status);
  endtask

  task remove(int vrf, bit v6, bit [127:0] addr, int length, int expect_status = StatusOk);
    step(OpRouteDelete, vrf, v6, addr, length, 0, expect_status);
  endtask

  // Stop the flood and compare everything once more
  task finish_steps();
    progress($sformatf(
             "%0d commands each followed by probes and a model compare, longest update %0d cycles (%s)",
             steps,
             longest,
             longest_text
             ));
    finish();
  endtask
endclass

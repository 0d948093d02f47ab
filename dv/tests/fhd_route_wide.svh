// A full 127-entry level-7 result array updated at full lookup load

class fhd_route_wide_array extends fhd_route_step_base;
  int vrf;
  bit [127:0] node;
  int wide_from = 120;
  int wide_updates;
  int wide_longest;

  function new(string name = "route_wide_array");
    super.new(name);
  endfunction

  // Internal prefix of relative length l and value v under the /42
  function bit [127:0] internal(int l, int v);
    bit [127:0] addr = node;
    if (l > 0) addr[85-:6] = 6'(v << (6 - l));
    return addr;
  endfunction

  // Entries the node's result array holds after the model's latest command
  function int entries();
    route_entry live[$];
    int count = 0;
    env.model.live_routes(live);
    foreach (live[i])
    if (live[i].v6 && live[i].vrf == vrf && live[i].length >= 42 && live[i].length <= 48 &&
        (live[i].prefix & fhd_model::prefix_mask(
            1'b1, 42
        )) == node)
      count++;
    return count;
  endfunction

  // One command, its update time printed once the array is wide
  task timed(bit [7:0] opcode, bit [127:0] addr, int length, int next_hop);
    int entries_before = entries();
    int after_count;
    int taken;
    step(opcode, vrf, 1'b1, addr, length, next_hop, StatusOk, 1'b0);
    after_count = entries();
    taken = env.update_time(env.last_command());
    if (entries_before >= wide_from || after_count >= wide_from) begin
      wide_updates++;
      if (taken > wide_longest) wide_longest = taken;
      progress($sformatf(
               "%s /%0d, array %0d to %0d entries: %0d cycles (limit %0d)",
               opcode_name(
                   opcode
               ),
               length,
               entries_before,
               after_count,
               taken,
               update_limit
               ));
    end
  endtask

  task run();
    int order[$];
    vrf  = 500 + $urandom_range(99);
    node = fhd_key_gen::random_addr() & fhd_model::prefix_mask(1'b1, 42);
    progress($sformatf("VRF %0d, level-7 node %032h/42", vrf, node));

    // Keys at the edges of every prefix, flooded from the start
    for (int l = 0; l < 6; l++)
      for (int v = 0; v < (1 << l); v++) add_prefix_keys(vrf, 1'b1, internal(l, v), 42 + l);
    for (int child = 0; child < 64; child++) add_prefix_keys(vrf, 1'b1, slash48(node, child), 48);
    flood_probes();

    // 63 internal prefixes and 64 /48s in a random order
    for (int i = 0; i < 127; i++) order.push_back(i);
    order.shuffle();
    foreach (order[i]) begin
      int entry = order[i];
      if (entry < 63) begin
        int l = $clog2(entry + 2) - 1;
        int v = entry + 1 - (1 << l);
        timed(OpRouteInsert, internal(l, v), 42 + l, 'h40000 | entry);
      end else begin
        timed(OpRouteInsert, slash48(node, entry - 63), 48, 'h40000 | entry);
      end
      if (i % 32 == 31) progress($sformatf("%0d of 127 entries", i + 1));
    end
    check(entries() == 127, $sformatf("array holds %0d entries, expected 127", entries()));
    probe_all();

    // Shrink and grow at the full size, and a replace in place
    for (int round = 0; round < 3; round++) begin
      int child = $urandom_range(63);
      int l = 1 + $urandom_range(4);
      int v = $urandom_range((1 << l) - 1);
      timed(OpRouteDelete, slash48(node, child), 48, 0);
      timed(OpRouteInsert, slash48(node, child), 48, 'h50000 | round);
      timed(OpRouteDelete, internal(l, v), 42 + l, 0);
      timed(OpRouteInsert, internal(l, v), 42 + l, 'h51000 | round);
      timed(OpRouteReplace, slash48(node, child), 48, 'h52000 | round);
    end
    probe_all();

    progress($sformatf(
             "%0d updates of arrays of %0d entries or more: longest %0d cycles against the %0d-cycle limit",
             wide_updates,
             wide_from,
             wide_longest,
             update_limit
             ));
    check(wide_longest <= update_limit, $sformatf(
          "wide array update took %0d cycles, over %0d", wide_longest, update_limit));
    finish_steps();
  endtask
endclass

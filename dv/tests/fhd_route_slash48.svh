// IPv6 /47, /48 and /49 routes at the level-7 and level-8 boundaries

class fhd_route_slash48 extends fhd_route_step_base;
  int vrf;
  bit [127:0] region;

  function new(string name = "route_slash48");
    super.new(name);
  endfunction

  // The /42 numbered n under the region's /36
  function bit [127:0] slash42(int n);
    bit [127:0] addr = region;
    addr[91:86] = 6'(n);
    return addr;
  endfunction

  function bit [127:0] child48(int n, int child);
    return slash48(slash42(n), child);
  endfunction

  // Half h of the /48 with the given child, and a deeper prefix inside that half
  function bit [127:0] child49(int n, int child, int half);
    bit [127:0] addr = child48(n, child);
    addr[79] = 1'(half);
    return addr;
  endfunction

  // Next hop naming the /42, the length and the child
  static function int hop(int n, int length, int child);
    return (n << 14) | (length << 7) | child;
  endfunction

  function void keys_for(bit [127:0] addr, int length);
    add_prefix_keys(vrf, 1'b1, addr, length);
  endfunction

  // A /48 that makes a fresh level-7 node, then more /48s into that node
  task fresh_node();
    int n = 1;
    progress("/48 into a fresh level-7 node, then the first and last bitmap bits");
    keys_for(child48(n, 5), 48);
    keys_for(child48(n, 0), 48);
    keys_for(child48(n, 63), 48);
    keys_for(child48(n, 4), 47);
    keys_for(child49(n, 5, 0), 49);
    keys_for(child49(n, 5, 1), 49);
    flood_probes();
    insert(vrf, 1'b1, child48(n, 5), 48, hop(n, 48, 5));
    insert(vrf, 1'b1, child48(n, 0), 48, hop(n, 48, 0));
    insert(vrf, 1'b1, child48(n, 63), 48, hop(n, 48, 63));
    insert(vrf, 1'b1, child48(n, 5), 48, hop(n, 48, 5), StatusExists);

    progress("/47 over two /48 bits, then both /49s under one /48");
    insert(vrf, 1'b1, child48(n, 4), 47, hop(n, 47, 4));
    insert(vrf, 1'b1, child49(n, 5, 0), 49, hop(n, 49, 10));
    insert(vrf, 1'b1, child49(n, 5, 1), 49, hop(n, 49, 11));
    replace(vrf, 1'b1, child48(n, 5), 48, hop(n, 48, 5) ^ 'h40);

    progress("deletes down to an empty level-7 node");
    remove(vrf, 1'b1, child48(n, 5), 48);
    remove(vrf, 1'b1, child49(n, 5, 0), 49);
    remove(vrf, 1'b1, child48(n, 4), 47);
    remove(vrf, 1'b1, child49(n, 5, 1), 49);
    remove(vrf, 1'b1, child48(n, 0), 48);
    remove(vrf, 1'b1, child48(n, 5), 48, StatusNotFound);
    remove(vrf, 1'b1, child48(n, 63), 48);
  endtask

  // /48s into a level-7 node that already holds internal prefixes
  task existing_node();
    int n = 2;
    progress("/48s into a level-7 node that holds a /42 and a /44, under a /41");
    keys_for(child48(n, 0), 41);
    keys_for(child48(n, 0), 42);
    keys_for(child48(n, 32), 44);
    keys_for(child48(n, 40), 48);
    keys_for(child48(n, 3), 48);
    keys_for(child48(n, 40), 47);
    flood_probes();
    insert(vrf, 1'b1, child48(n, 0), 41, hop(n, 41, 0));
    insert(vrf, 1'b1, child48(n, 32), 44, hop(n, 44, 32));
    insert(vrf, 1'b1, child48(n, 0), 42, hop(n, 42, 0));
    insert(vrf, 1'b1, child48(n, 40), 48, hop(n, 48, 40));
    insert(vrf, 1'b1, child48(n, 3), 48, hop(n, 48, 3));
    insert(vrf, 1'b1, child48(n, 40), 47, hop(n, 47, 40));
    replace(vrf, 1'b1, child48(n, 40), 48, hop(n, 48, 40) ^ 'h40);
    replace(vrf, 1'b1, child48(n, 3), 48, hop(n, 48, 3) ^ 'h40);

    progress("internal prefixes deleted before and after the /48s");
    remove(vrf, 1'b1, child48(n, 32), 44);
    remove(vrf, 1'b1, child48(n, 40), 48);
    remove(vrf, 1'b1, child48(n, 40), 47);
    remove(vrf, 1'b1, child48(n, 0), 42);
    remove(vrf, 1'b1, child48(n, 3), 48);
  endtask

  // /48 over existing /49s, and a /49 under an existing /48
  task over_and_under();
    int n = 3;
    bit [127:0] deep = child49(n, 9, 0);
    progress("/48 over existing /49s, a /53 and a /54");
    keys_for(child49(n, 9, 0), 49);
    keys_for(child49(n, 9, 1), 49);
    keys_for(deep, 53);
    keys_for(deep, 54);
    keys_for(child48(n, 9), 48);
    keys_for(child48(n, 10), 48);
    keys_for(child49(n, 10, 1), 49);
    keys_for(child48(n, 8), 47);
    flood_probes();
    insert(vrf, 1'b1, child49(n, 9, 0), 49, hop(n, 49, 18));
    insert(vrf, 1'b1, child49(n, 9, 1), 49, hop(n, 49, 19));
    insert(vrf, 1'b1, deep, 53, hop(n, 53, 9));
    insert(vrf, 1'b1, deep, 54, hop(n, 54, 9));
    insert(vrf, 1'b1, child48(n, 9), 48, hop(n, 48, 9));

    progress("/49 under an existing /48, then a /47 over both");
    insert(vrf, 1'b1, child48(n, 10), 48, hop(n, 48, 10));
    insert(vrf, 1'b1, child49(n, 10, 1), 49, hop(n, 49, 21));
    insert(vrf, 1'b1, child48(n, 8), 47, hop(n, 47, 8));
    replace(vrf, 1'b1, child48(n, 9), 48, hop(n, 48, 9) ^ 'h40);

    progress("deletes that leave the /48 bit with and without a level-8 child");
    remove(vrf, 1'b1, child49(n, 9, 0), 49);
    remove(vrf, 1'b1, child48(n, 9), 48);
    remove(vrf, 1'b1, deep, 53);
    remove(vrf, 1'b1, deep, 54);
    remove(vrf, 1'b1, child49(n, 9, 1), 49);
    remove(vrf, 1'b1, child48(n, 8), 47);
    remove(vrf, 1'b1, child49(n, 10, 1), 49);
    remove(vrf, 1'b1, child48(n, 10), 48);
  endtask

  // A /47, a /48 and a /49 on one path, inserted and deleted in every order
  task delete_orders();
    int n = 4;
    int orders[6][3] = '{'{0, 1, 2}, '{0, 2, 1}, '{1, 0, 2}, '{1, 2, 0}, '{2, 0, 1}, '{2, 1, 0}};
    bit [127:0] addr[3];
    int length[3] = '{47, 48, 49};
    addr[0] = child48(n, 20);
    addr[1] = child48(n, 21);
    addr[2] = child49(n, 21, 1);
    for (int i = 0; i < 3; i++) keys_for(addr[i], length[i]);
    keys_for(child48(n, 50), 45);
    flood_probes();
    for (int round = 0; round < 6; round++) begin
      int put = (round + 3) % 6;
      bit keeper = round % 2 == 1;
      progress($sformatf(
               "order %0d: insert /%0d /%0d /%0d, delete /%0d /%0d /%0d%s",
               round,
               length[orders[put][0]],
               length[orders[put][1]],
               length[orders[put][2]],
               length[orders[round][0]],
               length[orders[round][1]],
               length[orders[round][2]],
               keeper ? ", a /45 keeps the node" : ""
               ));
      if (keeper) insert(vrf, 1'b1, child48(n, 50), 45, hop(n, 45, round));
      for (int i = 0; i < 3; i++) begin
        int r = orders[put][i];
        insert(vrf, 1'b1, addr[r], length[r], hop(n, length[r], round * 8 + i));
      end
      for (int i = 0; i < 3; i++) begin
        int r = orders[round][i];
        remove(vrf, 1'b1, addr[r], length[r]);
      end
      if (keeper) remove(vrf, 1'b1, child48(n, 50), 45);
    end
  endtask

  task run();
    vrf = 300 + $urandom_range(99);
    region = fhd_key_gen::random_addr();
    progress($sformatf("VRF %0d, region %032h/36", vrf, region & fhd_model::prefix_mask(1'b1, 36)));

    // Decoys: the same bits in IPv4 and in the next VRF
    env.route_insert(vrf, 1'b0, region >> 96, 24, 'hf0024, StatusOk);
    env.route_insert(vrf + 1, 1'b1, child48(1, 5), 48, 'hf1048, StatusOk);
    env.route_insert(vrf + 1, 1'b1, child48(3, 9), 47, 'hf1047, StatusOk);
    wait_commands();
    add_prefix_keys(vrf + 1, 1'b1, child48(1, 5), 48);
    add_prefix_keys(vrf, 1'b0, region >> 96, 24);
    compare_model();

    fresh_node();
    existing_node();
    over_and_under();
    delete_orders();
    finish_steps();
  endtask
endclass

// Route lengths and block sizes for the cover points

class fhd_test_cov_routes extends fhd_directed_base;
  function new(string name = "cov_routes");
    super.new(name);
  endfunction

  // Insert one route of every length, look each up, then delete them
  task lengths(bit v6, int vrf, int list[$]);
    bit [127:0] addr[$];
    foreach (list[i]) begin
      bit [127:0] a = fhd_key_gen::random_addr();
      if (!v6) a[127:32] = '0;
      addr.push_back(a);
      env.route_insert(vrf, v6, a, list[i], 'h1_0000 + 100 * vrf + i, StatusOk);
    end
    settle();
    foreach (addr[i]) probe(v6 ? v6_key(vrf, addr[i]) : v4_key(vrf, addr[i][31:0]));
    settle();
    progress($sformatf("%0d %s routes inserted", list.size(), v6 ? "IPv6" : "IPv4"));
    foreach (list[i]) env.route_delete(vrf, v6, addr[i], list[i], StatusOk);
    settle();
    foreach (addr[i]) probe(v6 ? v6_key(vrf, addr[i]) : v4_key(vrf, addr[i][31:0]));
    settle();
    progress($sformatf("%0d %s routes deleted", list.size(), v6 ? "IPv6" : "IPv4"));
  endtask

  // Grow a level-1 child array from 1 to 64 children and shrink it again
  task child_arrays(int vrf);
    bit [127:0] top = fhd_key_gen::random_addr() & {6'h3f, 122'h0};
    for (int c = 0; c < 64; c++)
      env.route_insert(vrf, 1'b1, top | (128'(c) << 116), 12, 'h2_0000 + c, StatusOk);
    settle();
    for (int c = 0; c < 64; c += 7) probe(v6_key(vrf, top | (128'(c) << 116)));
    settle();
    progress("64 children under one level-1 node");
    for (int c = 63; c >= 0; c--) env.route_delete(vrf, 1'b1, top | (128'(c) << 116), 12, StatusOk);
    settle();
    progress("children deleted");
  endtask

  // Grow a level-10 result array from 1 to 127 words and shrink it again
  task result_arrays(int vrf);
    bit [127:0] base = fhd_key_gen::random_addr() & {60'hfff_ffff_ffff_ffff, 68'h0};
    bit [127:0] addr[$];
    int length[$];
    for (int l = 0; l < 6; l++)
      for (int v = 0; v < (1 << l); v++) begin
        addr.push_back(base | (128'(v) << (68 - l)));
        length.push_back(60 + l);
      end
    for (int v = 0; v < 64; v++) begin
      addr.push_back(base | (128'(v) << 62));
      length.push_back(66);
    end
    foreach (addr[i]) env.route_insert(vrf, 1'b1, addr[i], length[i], 'h3_0000 + i, StatusOk);
    settle();
    foreach (addr[i]) if (i % 5 == 0) probe(v6_key(vrf, addr[i] | 128'h1));
    settle();
    progress($sformatf("%0d prefixes under one level-10 node", addr.size()));
    foreach (addr[i]) env.route_delete(vrf, 1'b1, addr[i], length[i], StatusOk);
    settle();
    progress("level-10 prefixes deleted");
  endtask

  task run();
    int v4[$] = '{
        0,
        5,
        6,
        7,
        11,
        12,
        13,
        17,
        18,
        19,
        23,
        24,
        25,
        29,
        30,
        31,
        32,
        1,
        2,
        8,
        14,
        20,
        26
    };
    int v6[$];
    v6.push_back(0);
    for (int k = 1; k <= 10; k++) begin
      v6.push_back(6 * k - 1);
      v6.push_back(6 * k);
      v6.push_back(6 * k + 1);
    end
    v6.push_back(65);
    v6.push_back(66);
    watch();
    env.start_traffic(50);

    progress("IPv4 prefixes around every stride boundary, in IPv4 and trie lengths");
    lengths(1'b0, 30, v4);
    progress("IPv6 prefixes around every stride boundary");
    lengths(1'b1, 31, v6);
    progress("child arrays of every node size class");
    child_arrays(32);
    progress("result arrays of every size class");
    result_arrays(33);

    // Compare the counters once the traffic has stopped
    env.stop_traffic();
    step("done");
  endtask
endclass

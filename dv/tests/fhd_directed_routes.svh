// Route boundary tests

class fhd_test_boundary_routes extends fhd_directed_base;
  int         lengths_v4[$];
  int         lengths_v6[$];
  bit [ 31:0] path_v4;
  bit [127:0] path_v6;

  function new(string name = "boundary_routes");
    super.new(name);
  endfunction

  static function int next_hop_v4(int length);
    return 'h10000 + length;
  endfunction

  static function int next_hop_v6(int length);
    return 'h20000 + length;
  endfunction

  // Expected next hop on the nested paths of VRF 0
  task expect_path(bit v6, bit [127:0] addr);
    int shared = common_length(v6, addr, v6 ? path_v6 : {96'h0, path_v4});
    int best = -1;
    if (v6) begin
      foreach (lengths_v6[i])
      if (lengths_v6[i] <= shared && lengths_v6[i] > best) best = lengths_v6[i];
      expect_route(v6_key(0, addr), best >= 0, 1'b0, (best >= 0) ? next_hop_v6(best) : 0);
    end else begin
      foreach (lengths_v4[i])
      if (lengths_v4[i] <= shared && lengths_v4[i] > best) best = lengths_v4[i];
      expect_route(v4_key(0, addr[31:0]), best >= 0, 1'b0, (best >= 0) ? next_hop_v4(best) : 0);
    end
  endtask

  // First, last, one below and one above a prefix
  task edges(int vrf, bit v6, bit [127:0] addr, int length, bit on_path);
    bit [127:0] points[4];
    points[0] = first_addr(v6, addr, length);
    points[1] = last_addr(v6, addr, length);
    points[2] = points[0] - 1;
    points[3] = points[1] + 1;
    foreach (points[i]) begin
      if (!v6) points[i][127:32] = '0;
      if (on_path) expect_path(v6, points[i]);
      else if (v6) probe(v6_key(vrf, points[i]));
      else probe(v4_key(vrf, points[i][31:0]));
    end
  endtask

  task run();
    int vrfs[$];
    bit [127:0] scattered[$];
    int scattered_lengths[$];
    bit scattered_v6[$];
    watch();

    // Lengths at trie strides and one either side
    for (int length = 0; length <= MaxLenV4; length++) lengths_v4.push_back(length);
    lengths_v6 = '{0, 1};
    for (int stride = 6; stride <= MaxLenV6; stride += 6) begin
      lengths_v6.push_back(stride - 1);
      lengths_v6.push_back(stride);
      if (stride + 1 <= MaxLenV6) lengths_v6.push_back(stride + 1);
    end
    path_v4 = $urandom();
    path_v6 = fhd_key_gen::random_addr();

    // Nested IPv4 path in VRF 0
    progress($sformatf("IPv4 path %08h, every length 0 to 32 in VRF 0", path_v4));
    foreach (lengths_v4[i])
      env.route_insert(0, 1'b0, with_junk(1'b0, {96'h0, path_v4}, lengths_v4[i]), lengths_v4[i],
                       next_hop_v4(lengths_v4[i]), StatusOk);
    settle();
    foreach (lengths_v4[i]) edges(0, 1'b0, {96'h0, path_v4}, lengths_v4[i], 1'b1);
    step("IPv4 path edges checked");

    // Nested IPv6 path in the same VRF
    progress($sformatf("IPv6 path %032h, %0d lengths in VRF 0", path_v6, lengths_v6.size()));
    foreach (lengths_v6[i])
      env.route_insert(0, 1'b1, with_junk(1'b1, path_v6, lengths_v6[i]), lengths_v6[i], next_hop_v6(
                       lengths_v6[i]), StatusOk);
    settle();
    foreach (lengths_v6[i]) begin
      edges(0, 1'b1, path_v6, lengths_v6[i], 1'b1);
      expect_path(1'b1, path_v6 ^ {66'h0, 30'($urandom()), 32'($urandom())});
    end
    step("IPv6 path edges checked");

    // Families stay apart in one VRF
    progress("IPv4 keys against the IPv6 path and the reverse");
    for (int i = 0; i < 16; i++) begin
      expect_path(1'b0, {96'h0, path_v6[127:96] ^ (32'h1 << (i * 2))});
      expect_path(1'b1, {path_v4, 96'h0} ^ (128'h1 << (127 - 4 * i)));
    end
    step("families checked");

    // Scattered prefixes of every length in VRF 1023
    progress("scattered IPv4 and IPv6 prefixes in VRF 1023");
    foreach (lengths_v4[i]) begin
      bit [127:0] addr = {96'h0, 32'($urandom())};
      scattered.push_back(addr);
      scattered_lengths.push_back(lengths_v4[i]);
      scattered_v6.push_back(1'b0);
      env.route_insert(1023, 1'b0, with_junk(1'b0, addr, lengths_v4[i]), lengths_v4[i],
                       (lengths_v4[i] == 0) ? 0 : 'hfffff - lengths_v4[i], StatusOk);
    end
    foreach (lengths_v6[i]) begin
      bit [127:0] addr = fhd_key_gen::random_addr();
      if (lengths_v6[i] == 0) continue;
      scattered.push_back(addr);
      scattered_lengths.push_back(lengths_v6[i]);
      scattered_v6.push_back(1'b1);
      env.route_insert(1023, 1'b1, with_junk(1'b1, addr, lengths_v6[i]), lengths_v6[i],
                       'h30000 + lengths_v6[i], StatusOk);
    end
    settle();
    foreach (scattered[i]) edges(1023, scattered_v6[i], scattered[i], scattered_lengths[i], 1'b0);
    step("scattered prefixes checked");

    // One prefix per family in many VRFs
    vrfs = '{1, 2, 63, 64, 341, 511, 512, 767, 1022};
    progress($sformatf("same prefixes in %0d more VRFs", vrfs.size()));
    foreach (vrfs[i]) begin
      env.route_insert(vrfs[i], 1'b0, 128'h0a14_1e00, 24, 'h40000 + vrfs[i], StatusOk);
      env.route_insert(vrfs[i], 1'b1, 128'h2001_0db8_00ab_0000_0000_0000_0000_0000, 48,
                       'h50000 + vrfs[i], StatusOk);
    end
    settle();
    foreach (vrfs[i]) begin
      expect_route(v4_key(vrfs[i], 32'h0a14_1e4d), 1'b1, 1'b0, 'h40000 + vrfs[i]);
      expect_route(v4_key(vrfs[i], 32'h0a14_1f00), 1'b0, 1'b0, 0);
      expect_route(v6_key(vrfs[i], 128'h2001_0db8_00ab_ffff_0000_0000_0000_0001), 1'b1, 1'b0,
                   'h50000 + vrfs[i]);
      expect_route(v6_key(vrfs[i], 128'h2001_0db8_00ac_0000_0000_0000_0000_0000), 1'b0, 1'b0, 0);
      probe(v4_key(vrfs[i] + 1, 32'h0a14_1e4d));
      probe(v6_key(vrfs[i] - 1, 128'h2001_0db8_00ab_0000_0000_0000_0000_0001));
    end
    step("VRFs checked");

    // Everything once more at full rate
    progress("random boundary keys at every ready cycle");
    env.key_generator.vrfs = '{0, 1023, 1, 512};
    env.start_traffic();
    env.cycles(6000);
    env.stop_traffic();
    step("done");
  endtask
endclass

class fhd_test_host_vs_prefix extends fhd_directed_base;
  function new(string name = "host_vs_prefix");
    super.new(name);
  endfunction

  task run();
    bit [127:0] host = fhd_key_gen::random_addr();
    int vrf = 7;
    watch();
    host[63:62] = 2'b01;

    // Host route alone
    progress($sformatf("host route %032h in VRF %0d", host, vrf));
    env.host_insert(vrf, host, 'h60001, StatusOk);
    settle();
    expect_route(v6_key(vrf, host), 1'b1, 1'b1, 'h60001);
    expect_route(v6_key(vrf, host ^ 1), 1'b0, 1'b0, 0);
    expect_route(v6_key(vrf, host + 1), 1'b0, 1'b0, 0);
    expect_route(v6_key(vrf, host - 1), 1'b0, 1'b0, 0);
    expect_route(v6_key(vrf + 1, host), 1'b0, 1'b0, 0);
    expect_route(v6_key(vrf - 1, host), 1'b0, 1'b0, 0);
    begin
      key_item k = v4_key(vrf, host[31:0]);
      k.dst = host;
      expect_route(k, 1'b0, 1'b0, 0);
    end
    step("host route alone");

    // Covering /64
    env.route_insert(vrf, 1'b1, with_junk(1'b1, host, 64), 64, 'h60064, StatusOk);
    settle();
    expect_route(v6_key(vrf, host), 1'b1, 1'b1, 'h60001);
    expect_route(v6_key(vrf, host ^ 1), 1'b1, 1'b0, 'h60064);
    expect_route(v6_key(vrf, host ^ (128'h1 << 63)), 1'b1, 1'b0, 'h60064);
    expect_route(v6_key(vrf, host ^ (128'h1 << 64)), 1'b0, 1'b0, 0);
    expect_route(v6_key(vrf, host + 1), 1'b1, 1'b0, 'h60064);
    expect_route(v6_key(vrf, host - 1), 1'b1, 1'b0, 'h60064);
    step("host route under a /64");

    // Covering /66 between them
    env.route_insert(vrf, 1'b1, with_junk(1'b1, host, 66), 66, 'h60066, StatusOk);
    settle();
    expect_route(v6_key(vrf, host), 1'b1, 1'b1, 'h60001);
    expect_route(v6_key(vrf, host ^ 1), 1'b1, 1'b0, 'h60066);
    expect_route(v6_key(vrf, host ^ (128'h1 << 61)), 1'b1, 1'b0, 'h60066);
    expect_route(v6_key(vrf, host ^ (128'h1 << 62)), 1'b1, 1'b0, 'h60064);
    expect_route(v6_key(vrf, host ^ (128'h1 << 63)), 1'b1, 1'b0, 'h60064);
    expect_route(v6_key(vrf, {host[127:62], 62'h0}), 1'b1, 1'b0, 'h60066);
    expect_route(v6_key(vrf, {host[127:62], {62{1'b1}}}), 1'b1, 1'b0, 'h60066);
    step("host route under a /66");

    // Default route
    env.route_insert(vrf, 1'b1, fhd_key_gen::random_addr(), 0, 'h60000, StatusOk);
    settle();
    expect_route(v6_key(vrf, host), 1'b1, 1'b1, 'h60001);
    expect_route(v6_key(vrf, host ^ (128'h1 << 64)), 1'b1, 1'b0, 'h60000);
    expect_route(v6_key(vrf, ~host), 1'b1, 1'b0, 'h60000);
    step("host route under /0");

    // IPv4 keys with the host address
    progress("IPv4 keys never see host routes");
    env.route_insert(vrf, 1'b0, {96'h0, host[31:0]}, 32, 'h64032, StatusOk);
    settle();
    begin
      key_item k = v4_key(vrf, host[31:0]);
      k.dst = host;
      expect_route(k, 1'b1, 1'b0, 'h64032);
      k = v4_key(vrf, host[31:0] ^ 1);
      k.dst[127:32] = host[127:32];
      expect_route(k, 1'b0, 1'b0, 0);
    end
    step("IPv4 keys checked");

    // Neighbour host routes and the same address in another VRF
    env.host_insert(vrf, host ^ 1, 'h60002, StatusOk);
    env.host_insert(vrf + 1, host, 'h60008, StatusOk);
    settle();
    expect_route(v6_key(vrf, host), 1'b1, 1'b1, 'h60001);
    expect_route(v6_key(vrf, host ^ 1), 1'b1, 1'b1, 'h60002);
    expect_route(v6_key(vrf, host ^ 2), 1'b1, 1'b0, 'h60066);
    expect_route(v6_key(vrf + 1, host), 1'b1, 1'b1, 'h60008);
    expect_route(v6_key(vrf + 1, host ^ 1), 1'b0, 1'b0, 0);
    step("neighbour host routes");

    // Host route at the edges of the address space
    env.host_insert(vrf, '0, 'h00000, StatusOk);
    env.host_insert(vrf, '1, 'hfffff, StatusOk);
    settle();
    expect_route(v6_key(vrf, '0), 1'b1, 1'b1, 'h00000);
    expect_route(v6_key(vrf, '1), 1'b1, 1'b1, 'hfffff);
    expect_route(v6_key(vrf, 128'h1), 1'b1, 1'b0, 'h60000);
    step("done");
  endtask
endclass

// Results in order across back-to-back updates of one address

class fhd_result_order extends fhd_route_base;
  int rounds = 30;
  int vrf;
  bit [127:0] v4_addr;
  bit [127:0] cover_addr;
  bit [127:0] v6_addr;
  bit [127:0] host_addr;

  function new(string name = "result_order");
    super.new(name);
  endfunction

  // Keys on the addresses, with a few neighbours
  function void order_keys(ref key_item keys[$]);
    repeat (5) keys.push_back(make_key(vrf, 1'b0, v4_addr));
    repeat (3) keys.push_back(make_key(vrf, 1'b0, cover_addr));
    repeat (5) keys.push_back(make_key(vrf, 1'b1, v6_addr));
    repeat (5) keys.push_back(make_key(vrf, 1'b1, host_addr));
    keys.push_back(make_key(vrf, 1'b0, v4_addr ^ 128'h80));
    keys.push_back(make_key(vrf, 1'b1, v6_addr ^ (128'h1 << 70)));
  endfunction

  // Queue one command behind at most two others
  task queue_route(bit [7:0] opcode, bit v6, bit [127:0] addr, int length, int next_hop);
    throttle(3);
    case (opcode)
      OpRouteInsert: env.route_insert(vrf, v6, addr, length, next_hop, StatusOk);
      OpRouteReplace: env.route_replace(vrf, v6, addr, length, next_hop, StatusOk);
      default: env.route_delete(vrf, v6, addr, length, StatusOk);
    endcase
  endtask

  task run();
    key_item keys[$];
    int hop = 1;
    void'($value$plusargs("rounds=%d", rounds));
    vrf = 700 + $urandom_range(99);
    v4_addr = {96'h0, 32'($urandom())};
    cover_addr = v4_addr ^ 128'h0080_0000;
    v6_addr = fhd_key_gen::random_addr();
    host_addr = v6_addr ^ (128'h1 << 120);
    progress($sformatf(
             "VRF %0d, %0d rounds of 19 updates on two IPv4 and two IPv6 addresses", vrf, rounds));

    // Routes that the updates below change the results of
    env.route_insert(vrf, 1'b0, v4_addr, 0, 'h1_0000, StatusOk);
    env.route_insert(vrf, 1'b0, v4_addr, 16, 'h1_0016, StatusOk);
    env.route_insert(vrf, 1'b0, v4_addr, 24, 'h1_0024, StatusOk);
    env.route_insert(vrf, 1'b1, v6_addr, 0, 'h1_6000, StatusOk);
    env.route_insert(vrf, 1'b1, v6_addr, 56, 'h1_6056, StatusOk);
    wait_commands();
    order_keys(keys);
    start_flood(keys);
    env.cycles(100);

    // A covering insert or a host insert then a /0 replace, array growth and shrinking, host
    // routes on top
    for (int round = 0; round < rounds; round++) begin
      throttle(3);
      env.host_insert(vrf, host_addr, hop++, StatusOk);
      queue_route(OpRouteReplace, 1'b1, host_addr, 0, hop++);
      throttle(3);
      env.host_delete(vrf, host_addr, StatusOk);
      queue_route(OpRouteInsert, 1'b1, host_addr, 3, hop++);
      queue_route(OpRouteReplace, 1'b1, host_addr, 0, hop++);
      queue_route(OpRouteDelete, 1'b1, host_addr, 3, 0);
      queue_route(OpRouteReplace, 1'b0, v4_addr, 24, hop++);
      queue_route(OpRouteInsert, 1'b0, cover_addr, 8, hop++);
      queue_route(OpRouteReplace, 1'b0, cover_addr, 0, hop++);
      queue_route(OpRouteInsert, 1'b0, v4_addr, 23, hop++);
      queue_route(OpRouteInsert, 1'b0, v4_addr, 28, hop++);
      queue_route(OpRouteReplace, 1'b1, v6_addr, 56, hop++);
      throttle(3);
      env.host_insert(vrf, v6_addr, hop++, StatusOk);
      queue_route(OpRouteReplace, 1'b0, v4_addr, 28, hop++);
      throttle(3);
      env.host_delete(vrf, v6_addr, StatusOk);
      queue_route(OpRouteDelete, 1'b0, v4_addr, 28, 0);
      queue_route(OpRouteDelete, 1'b0, cover_addr, 8, 0);
      queue_route(OpRouteReplace, 1'b0, cover_addr, 0, hop++);
      queue_route(OpRouteDelete, 1'b0, v4_addr, 23, 0);
      if (round % 10 == 9)
        progress($sformatf(
                 "%0d rounds, %0d results checked, floor at state %0d, %0d errors",
                 round + 1,
                 env.scoreboard.results_checked,
                 env.scoreboard.floor,
                 env.errors()
                 ));
    end
    wait_commands();
    env.cycles(100);
    finish();
  endtask
endclass

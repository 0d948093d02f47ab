// Insert and delete churn with pool accounting

class fhd_route_churn extends fhd_route_base;
  int table_size = 1000;
  int churn_commands = 2000;
  int band = 40;
  int vrfs[$];
  route_entry recent[$];

  function new(string name = "route_churn");
    super.new(name);
  endfunction

  // Clustered prefix: extends a recent route or starts a new cluster
  function route_entry new_route();
    route_entry route;
    bit v6 = $urandom_range(2) == 0;
    bit [127:0] addr = fhd_key_gen::random_addr();
    int max_length = v6 ? MaxLenV6 : MaxLenV4;
    int length = v6 ? 16 + $urandom_range(48) : 8 + $urandom_range(16);
    route.vrf = 10'(vrfs[$urandom_range(vrfs.size()-1)]);
    if (recent.size() > 0 && $urandom_range(3) != 0) begin
      route_entry base = recent[$urandom_range(recent.size()-1)];
      if (base.length < (base.v6 ? MaxLenV6 : MaxLenV4) - 2) begin
        v6 = base.v6;
        max_length = v6 ? MaxLenV6 : MaxLenV4;
        route.vrf = base.vrf;
        length = base.length + 1 + $urandom_range(v6 ? 12 : 6);
        addr = (addr & ~fhd_model::prefix_mask(v6, base.length)) | base.prefix;
      end
    end
    if ($urandom_range(19) == 0) length = $urandom_range(max_length);
    if (v6 && $urandom_range(9) == 0) length = 64 + $urandom_range(2);
    if (length > max_length) length = max_length;
    route.v6 = v6;
    route.length = length;
    route.prefix = fhd_model::family_addr(v6, addr) & fhd_model::prefix_mask(v6, length);
    recent.push_back(route);
    if (recent.size() > 48) void'(recent.pop_front());
    return route;
  endfunction

  task insert_new();
    route_entry route = new_route();
    env.route_insert(route.vrf, route.v6, with_junk(route.v6, route.prefix, route.length),
                     route.length, $urandom_range((1 << 20) - 1));
  endtask

  task delete_or_replace(route_entry live[$], bit replace);
    route_entry target = live[$urandom_range(live.size()-1)];
    bit [127:0] addr = with_junk(target.v6, target.prefix, target.length);
    if (replace)
      env.route_replace(target.vrf, target.v6, addr, target.length, $urandom_range((1 << 20) - 1));
    else env.route_delete(target.vrf, target.v6, addr, target.length);
  endtask

  task run();
    route_entry live[$];
    int next_check;
    int live_count;
    void'($value$plusargs("routes=%d", table_size));
    void'($value$plusargs("commands=%d", churn_commands));
    vrfs = '{0, 3, $urandom_range(1023)};
    progress($sformatf(
             "rated-capacity churn at 90 percent takes too long for the suite, so this run holds %0d routes and makes %0d changes",
             table_size,
             churn_commands
             ));

    // Fill to the table size, lookups start with the churn
    while (env.model.routes_v4 + env.model.routes_v6 < table_size) begin
      throttle(6);
      insert_new();
      if (env.last_command() % 400 == 0) begin
        quiet_point();
        progress($sformatf(
                 "filling: %0d routes, POOL_FREE%s",
                 env.model.routes_v4 + env.model.routes_v6,
                 pool_text()
                 ));
      end
    end
    quiet_point();
    progress($sformatf(
             "table filled with %0d IPv4 and %0d IPv6 routes, POOL_FREE%s",
             env.model.routes_v4,
             env.model.routes_v6,
             pool_text()
             ));

    // Churn around the table size, with pool checks at random quiet points
    traffic(vrfs);
    next_check = 50 + $urandom_range(200);
    for (int i = 1; i <= churn_commands; i++) begin
      int pick = $urandom_range(99);
      throttle(4);
      live_count = env.model.routes_v4 + env.model.routes_v6;
      env.model.live_routes(live);
      if (pick < 10) delete_or_replace(live, 1'b1);
      else if (live_count < table_size - band || (live_count <= table_size + band && pick < 55))
        insert_new();
      else delete_or_replace(live, 1'b0);
      if (i == next_check || i == churn_commands) begin
        quiet_point();
        next_check = i + 50 + $urandom_range(200);
        progress($sformatf(
                 "%0d changes, %0d routes, %0d results checked, %0d errors, POOL_FREE%s",
                 i,
                 env.model.routes_v4 + env.model.routes_v6,
                 env.scoreboard.results_checked,
                 env.errors(),
                 pool_text()
                 ));
      end
    end
    finish();
  endtask
endclass

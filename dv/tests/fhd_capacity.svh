// Capacity tests

`include "dv/tests/fhd_capacity_routes.svh"

typedef struct {
  bit [7:0] opcode;
  bit [7:0] tag;
  int       route;
} capacity_command;

class fhd_test_capacity extends fhd_test_base;
  // Run settings
  int load_percent = 90;
  bit random_load;
  bit churn;
  int scale_percent = 100;
  int churn_pairs = 32768;
  int spot_keys = 2000;
  int window = 8;
  int table_seed = 1;

  fhd_route_table route_set;
  fhd_trie_usage usage;
  fhd_scoreboard sink;

  // Commands in flight, in order
  capacity_command outstanding[$];
  longint issued;
  longint completed;
  event completion_seen;

  // Live and spare routes per family, and routes refused for lack of space
  int live[2][$];
  int spare[2][$];
  int refused[$];
  int stored[2];
  int refusals;
  int phase_refusals;

  // Execution cycles of the completions
  longint phase_commands;
  longint phase_cycle_sum;
  int phase_cycle_max;

  // Progress timing
  real wall_start;
  longint cycle_start;

  function new(string name = "capacity");
    super.new(name);
  endfunction

  // Wall clock from the host, in seconds
  static function real wall_seconds();
    int  fd = $fopen("/proc/uptime", "r");
    real seconds = 0.0;
    if (fd == 0) return 0.0;
    void'($fscanf(fd, "%f", seconds));
    $fclose(fd);
    return seconds;
  endfunction

  function int scaled(int rated, int percent);
    return int'((longint'(rated) * percent * scale_percent + 5000) / 10000);
  endfunction

  // Take every completion off the stream, in order
  task watch_completions();
    forever begin
      @(posedge env.sys.clk);
      if (!(env.sys.rst_n && env.cpl.tvalid && env.cpl.tready)) continue;
      completion(env.cpl.tdata);
    end
  endtask

  function void completion(bit [63:0] data);
    capacity_command c;
    int status = int'(data[19:16]);
    int cycles = int'(data[47:32]);
    capacity_route r;
    if (outstanding.size() == 0) begin
      env.scoreboard.fail($sformatf("completion %016h with no command outstanding", data));
      return;
    end
    c = outstanding.pop_front();
    r = route_set.routes[c.route];
    completed++;
    env.scoreboard.check(data[7:0] == c.opcode && data[15:8] == c.tag, $sformatf(
                         "completion %016h for %s tag %02h", data, opcode_name(c.opcode), c.tag));
    phase_commands++;
    phase_cycle_sum += cycles;
    if (cycles > phase_cycle_max) phase_cycle_max = cycles;

    // Insert: OK stores the route, NO_SPACE is a failure of the load
    if (c.opcode == OpRouteInsert) begin
      if (status == StatusOk) begin
        env.scoreboard.pass();
        usage.insert(r);
        live[r.v6].push_back(c.route);
        stored[r.v6]++;
      end else begin
        if (status == StatusNoSpace) begin
          refusals++;
          phase_refusals++;
          refused.push_back(c.route);
        end
        env.scoreboard.fail($sformatf(
                            "ROUTE_INSERT vrf %0d %s %0h/%0d completed with %s",
                            r.vrf,
                            r.v6 ? "v6" : "v4",
                            r.prefix,
                            r.length,
                            status_name(
                                status
                            )
                            ));
        spare[r.v6].push_back(c.route);
      end
    end else begin
      env.scoreboard.check(status == StatusOk, $sformatf(
                           "ROUTE_DELETE vrf %0d %s %0h/%0d completed with %s",
                           r.vrf,
                           r.v6 ? "v6" : "v4",
                           r.prefix,
                           r.length,
                           status_name(
                               status
                           )
                           ));
      if (status == StatusOk) begin
        usage.remove(r);
        spare[r.v6].push_back(c.route);
        stored[r.v6]--;
      end else live[r.v6].push_back(c.route);
    end
    ->completion_seen;
  endfunction

  // Queue one route command once the window has room
  task issue(bit [7:0] opcode, int route);
    capacity_route r = route_set.routes[route];
    capacity_command c;
    fhd_command packet;
    while (issued - completed >= window) @(completion_seen);
    packet =
        fhd_command::route(opcode, env.take_tag(), r.vrf, r.v6, r.prefix, r.length, r.next_hop);
    c.opcode = opcode;
    c.tag = packet.tag;
    c.route = route;
    outstanding.push_back(c);
    env.cmd_driver.queued.push_back(packet);
    issued++;
  endtask

  task drain();
    while (completed < issued) @(completion_seen);
  endtask

  // Take a random element out of a list
  static function int take_random(ref int list[$]);
    int i = $urandom_range(list.size() - 1);
    int item = list[i];
    list[i] = list[list.size()-1];
    void'(list.pop_back());
    return item;
  endfunction

  function void start_phase();
    phase_refusals  = 0;
    phase_commands  = 0;
    phase_cycle_sum = 0;
    phase_cycle_max = 0;
    usage.clear_requests();
    wall_start  = wall_seconds();
    cycle_start = env.sys.cycle;
  endfunction

  function void show_progress(string what, longint done, longint total);
    real elapsed = wall_seconds() - wall_start;
    real rate = (elapsed > 0.0) ? real'(env.sys.cycle - cycle_start) / elapsed : 0.0;
    real left = (done > 0) ? elapsed * real'(total - done) / real'(done) : 0.0;
    progress($sformatf(
             "%s %0d of %0d, %0d stored, %0d refused, %0.0f cycles/s, %0.0f s so far, about %0.0f s left",
             what,
             done,
             total,
             stored[0] + stored[1],
             refusals,
             rate,
             elapsed,
             left
             ));
  endfunction

  // Insert routes in the given order
  task load(string what, int order[$]);
    int step = (order.size() / 50 > 1000) ? order.size() / 50 : 1000;
    start_phase();
    progress($sformatf("%s: %0d inserts", what, order.size()));
    foreach (order[i]) begin
      issue(OpRouteInsert, order[i]);
      if ((i + 1) % step == 0) show_progress(what, i + 1, order.size());
    end
    drain();
    show_progress(what, order.size(), order.size());
  endtask

  // Delete a random live route and insert a spare one of the same family
  task churn_routes(int pairs);
    int step = (pairs / 20 > 500) ? pairs / 20 : 500;
    start_phase();
    progress($sformatf("churn: %0d delete and insert pairs", pairs));
    for (int i = 0; i < pairs; i++) begin
      bit v6 = $urandom_range(stored[0] + stored[1] - 1) >= stored[0];
      if (live[v6].size() == 0 || spare[v6].size() == 0) v6 = !v6;
      if (live[v6].size() == 0 || spare[v6].size() == 0) break;
      issue(OpRouteDelete, take_random(live[v6]));
      issue(OpRouteInsert, take_random(spare[v6]));
      if ((i + 1) % step == 0) show_progress("churn pairs", i + 1, pairs);
    end
    drain();
    show_progress("churn pairs", pairs, pairs);
  endtask

  // Read the pools and print the figures
  task report_figures(string label, bit show_stranded);
    bit [31:0] data;
    longint free_words[CapacityPools];
    longint in_use[CapacityPools];
    longint node_bits = 0;
    longint used_bits = 0;
    int routes = stored[0] + stored[1];

    // Let deferred frees be released
    env.cycles(256);
    for (int p = 0; p < CapacityPools; p++) begin
      env.axil_read(RegPoolFree + 12'(4 * p), data);
      free_words[p] = longint'(data);
      in_use[p] = CapacityPoolWords[p] - CapacityPoolReserve[p] - free_words[p];
      node_bits += longint'(CapacityPoolWords[p]) *
          ((p == CapacityResultPool) ? CapacityResultBits : CapacityNodeBits);
      used_bits += in_use[p] * ((p == CapacityResultPool) ? CapacityResultBits : CapacityNodeBits);
    end
    env.expect_register(RegRoutesV4, stored[0], "ROUTES_V4");
    env.expect_register(RegRoutesV6, stored[1], "ROUTES_V6");

    $display("");
    $display("== %s, scale %0d percent ==", label, scale_percent);
    $display("Routes stored: %0d IPv4, %0d IPv6, %0d in all", stored[0], stored[1], routes);
    $display("NO_SPACE refusals: %0d in this phase, %0d in the run", phase_refusals, refusals);
    if (routes > 0) begin
      $display(
          "Node and result SRAM per stored route: %0d bits / %0d routes = %0.2f bits (limit 96)",
          node_bits, routes, real'(node_bits) / real'(routes));
      $display("Node and result bits in use per stored route: %0d bits / %0d routes = %0.2f bits",
               used_bits, routes, real'(used_bits) / real'(routes));
    end
    if (phase_commands > 0)
      $display(
          "Execution cycles per command: mean %0.1f, max %0d over %0d commands",
          real'(phase_cycle_sum) / real'(phase_commands),
          phase_cycle_max,
          phase_commands
      );
    $display("pool   words  reserve  POOL_FREE   in use  use%%   needed  excess%s",
             show_stranded ? "  listed  stranded" : "");
    for (int p = 0; p < CapacityPools; p++) begin
      string  extra;
      longint listed = usage.listed_words(p);
      longint stranded = usage.stranded(p);

      // The shadow lists ignore split blocks, so neither figure can exceed what the pool reports
      if (listed > free_words[p]) listed = free_words[p];
      if (stranded > free_words[p]) stranded = free_words[p];
      if (show_stranded) extra = $sformatf("  %6d  %8d", listed, stranded);
      $display("%4d  %6d  %7d  %9d  %7d  %4.1f  %7d  %6d%s", p, CapacityPoolWords[p],
               CapacityPoolReserve[p], free_words[p], in_use[p],
               100.0 * real'(in_use[p]) / real'(CapacityPoolWords[p]), usage.needed[p],
               in_use[p] - usage.needed[p], extra);
    end
    $display("");
    $fflush();
  endtask

  // Look up a sample of the table and check every result against the reference model
  task spot_check(string label);
    int keys = 0;
    route_entry grouped[int][$];
    fhd_random draw = new(table_seed, 12);

    // Give the monitors back and hand the live table to the model
    env.cmd_monitor.scoreboard = env.scoreboard;
    env.cpl_monitor.scoreboard = env.scoreboard;
    for (int f = 0; f < 2; f++)
      foreach (live[f][i]) begin
        capacity_route r = route_set.routes[live[f][i]];
        route_entry entry;
        int key = fhd_model::route_key(r.v6, r.vrf);
        entry.v6 = r.v6;
        entry.vrf = r.vrf;
        entry.length = r.length;
        entry.prefix = r.prefix;
        entry.next_hop = r.next_hop;
        entry.born = 0;
        entry.died = Forever;
        grouped[key].push_back(entry);
      end
    env.model.routes = grouped;
    env.model.routes_v4 = stored[0];
    env.model.routes_v6 = stored[1];

    // Keys inside live routes, inside refused routes, and anywhere
    for (int i = 0; i < spot_keys; i++) begin
      key_item k = '{default: 0};
      capacity_route r;
      int pick = int'(draw.range(19));
      int all = live[0].size() + live[1].size();
      bit [127:0] random_bits = {draw.word(), draw.word(), draw.word(), draw.word()};
      if (pick == 0 && refused.size() > 0)
        r = route_set.routes[refused[draw.range(refused.size()-1)]];
      else if (all > 0) begin
        int n = int'(draw.range(all - 1));
        r = route_set.routes[(n<live[0].size())?live[0][n] : live[1][n-live[0].size()]];
      end
      k.tag = 8'(i);
      k.vrf = r.vrf;
      k.v6  = r.v6;
      k.dst = r.prefix | (random_bits & ~fhd_model::prefix_mask(r.v6, r.length));
      if (pick == 1) begin
        k.vrf = 10'(draw.range(1023));
        k.v6  = draw.range(1);
        k.dst = random_bits;
      end
      if (!k.v6) k.dst[127:32] = '0;
      k.src   = {draw.word(), draw.word(), draw.word(), draw.word()};
      k.proto = 8'(draw.word());
      k.sport = 16'(draw.word());
      k.dport = 16'(draw.word());
      env.lookup(k);
      keys++;
    end
    env.wait_quiet();
    progress($sformatf("%s: %0d lookups checked against the model", label, keys));

    // Keep the bulk commands away from the reference model again
    env.model.routes.delete();
    env.cmd_monitor.scoreboard = sink;
    env.cpl_monitor.scoreboard = sink;
  endtask

  // Words each pool needs for the whole table, from the trie shape alone
  function void report_needed(int order[$]);
    fhd_trie_usage shape = new();
    foreach (order[i]) shape.insert(route_set.routes[order[i]]);
    $display("pool   words  reserve   needed  usable  short");
    for (int p = 0; p < CapacityPools; p++) begin
      longint usable = CapacityPoolWords[p] - CapacityPoolReserve[p];
      $display("%4d  %6d  %7d  %7d  %6d  %5d", p, CapacityPoolWords[p], CapacityPoolReserve[p],
               shape.needed[p], usable, (shape.needed[p] > usable) ? shape.needed[p] - usable : 0);
    end
  endfunction

  task run();
    int order[$];
    int count_v4;
    int count_v6;
    int first_spare;
    fhd_model sink_model;
    void'($value$plusargs("scale=%d", scale_percent));
    void'($value$plusargs("load=%d", load_percent));
    void'($value$plusargs("churn=%d", churn_pairs));
    void'($value$plusargs("spot=%d", spot_keys));
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("table_seed=%d", table_seed));
    churn_pairs = scaled(churn_pairs, 100);
    count_v4 = scaled(262144, load_percent);
    count_v6 = scaled(65536, load_percent);

    // Generate the table
    route_set = new(table_seed);
    usage = new();
    progress($sformatf(
             "generating %0d IPv4 and %0d IPv6 routes (%0d percent load at scale %0d)",
             count_v4,
             count_v6,
             load_percent,
             scale_percent
             ));
    route_set.generate_routes(count_v4, count_v6);
    progress(route_set.mix_summary(1'b0, 0));
    progress(route_set.mix_summary(1'b1, 0));
    if (random_load) route_set.random_order(0, order);
    else route_set.prefix_order(0, order);

    // Print the words the table needs without loading it
    if ($test$plusargs("model_only")) begin
      report_needed(order);
      return;
    end

    // The reference model scans every route of a VRF on each command, so the bulk commands
    // bypass it and completions are checked here. A silent sink takes the monitors' events.
    sink_model = new();
    sink = new(sink_model);
    sink.show_limit = 0;
    sink.shown = 1;
    env.cmd_monitor.scoreboard = sink;
    env.cpl_monitor.scoreboard = sink;
    fork
      watch_completions();
    join_none

    // Bulk load and its figures
    load(random_load ? "random-order load" : "prefix-order load", order);
    report_figures($sformatf(
                   "%0d percent load in %s order", load_percent, random_load ? "random" : "prefix"),
                   random_load);
    spot_check("after the load");

    // Churn at the same load with spare routes from the same rule
    if (churn) begin
      first_spare = route_set.routes.size();
      route_set.generate_routes(scaled(262144, 100 - load_percent), scaled(65536, 100 - load_percent
                                ));
      for (int i = first_spare; i < route_set.routes.size(); i++)
      spare[route_set.routes[i].v6].push_back(i);
      progress($sformatf("%0d spare routes for churn", route_set.routes.size() - first_spare));
      churn_routes(churn_pairs);
      report_figures(
          $sformatf(
          "after %0d delete and insert pairs at %0d percent load", churn_pairs, load_percent),
          1'b1);
      spot_check("after churn");
    end

    env.cmd_monitor.scoreboard = env.scoreboard;
    env.cpl_monitor.scoreboard = env.scoreboard;
    progress($sformatf("done, %0d NO_SPACE refusals", refusals));
  endtask
endclass

function automatic fhd_test_base fhd_capacity_create(string name);
  fhd_test_capacity test = new(name);
  case (name)
    "capacity": ;
    "capacity_full": test.load_percent = 100;
    "capacity_churn": begin
      test.random_load = 1'b1;
      test.churn = 1'b1;
    end
    default: return null;
  endcase
  return test;
endfunction

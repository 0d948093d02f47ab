// Capacity tests

`include "dv/tests/fhd_capacity_routes.svh"
`include "dv/tests/fhd_capacity_small.svh"

typedef struct {
  bit [7:0] opcode;
  bit [7:0] tag;
  int       route;
} capacity_command;

// Keys inside live routes of the capacity table, a few anywhere
// One NO_SPACE refusal: the block class each pool had to supply, and the pools then
typedef struct {
  int route;
  int need_class[CapacityPools];
  bit shadow_short[CapacityPools];
  longint needed_then[CapacityPools];
  longint listed_then[CapacityPools];
  longint never_used_then[CapacityPools];
} capacity_refusal;

// Churn updates by what they did to the canonical trie
typedef enum int {
  ChangeInsert = 0,
  ChangeSplitOwn = 1,
  ChangeSplitMiddle = 2,
  ChangeSplitLast = 3,
  ChangeSplitInside = 4,
  ChangeRefused = 5,
  ChangeDelete = 6,
  ChangeMergeNeither = 7,
  ChangeMergeAbove = 8,
  ChangeMergeBelow = 9,
  ChangeMergeBoth = 10
} capacity_change_e;

localparam int CapacityChanges = 11;
localparam int CapacityRefusalsShown = 10;

class fhd_capacity_keys extends fhd_key_gen;
  fhd_route_table route_set;
  int live[2][$];

  function new(fhd_model model, int seed);
    super.new(model, seed);
  endfunction

  virtual function key_item next();
    key_item k = '{default: 0};
    bit [127:0] random_bits = draw_addr();
    int all = live[0].size() + live[1].size();
    draws++;
    if (all > 0 && random.range(15) != 0) begin
      int n = int'(random.range(all - 1));
      capacity_route r = route_set.routes[(n < live[0].size()) ? live[0][n] :
                                          live[1][n-live[0].size()]];
      k.vrf = r.vrf;
      k.v6  = r.v6;
      k.dst = r.prefix | (random_bits & ~fhd_model::prefix_mask(r.v6, r.length));
    end else begin
      k.vrf = 10'(random.range(CapacityVrfs - 1));
      k.v6  = random.range(1);
      k.dst = random_bits;
    end
    if (!k.v6) k.dst[127:32] = '0;
    k.src   = draw_addr();
    k.proto = 8'(random.word());
    k.sport = draw_port();
    k.dport = draw_port();
    return k;
  endfunction
endclass

class fhd_test_capacity extends fhd_test_base;
  // Run settings
  int load_percent = 90;
  bit random_load;
  bit churn;
  bit refusal_fails = 1'b1;
  int scale_percent = 100;
  int churn_pairs = 32768;
  int spot_keys = 2000;
  int window = 8;
  int table_seed = 1;
  int sample_period = 64;

  fhd_route_table route_set;
  fhd_trie_usage usage;
  fhd_scoreboard sink;
  fhd_capacity_keys keys;

  // Declared words per pool, from POOL_FREE after reset plus the reserve
  longint pool_words[CapacityPools];
  longint reset_free[CapacityPools];

  // Lowest and latest POOL_FREE seen while loading
  longint lowest_free[CapacityPools];
  longint latest_free[CapacityPools];
  bit sampling;
  longint samples;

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

  // Command timing: last beats, completions, execution cycles
  longint last_beats[$];
  longint previous_completion;
  bit timing;
  longint phase_commands;
  longint phase_cycle_sum;
  int phase_cycle_max;
  longint timed_updates;
  longint update_sum;
  int update_max;

  // Update time and execution cycles per trie change
  longint change_count[CapacityChanges];
  longint change_sum[CapacityChanges];
  int change_max[CapacityChanges];
  longint change_cycle_sum[CapacityChanges];
  int change_cycle_max[CapacityChanges];

  // Refusals waiting for a quiet point, and what they showed per pool and per length
  capacity_refusal pending_refusals[$];
  event refusal_noted;
  bit holding;
  int refusals_settled;
  int refused_need[CapacityPools];
  int refused_short[CapacityPools];
  int refused_shadow[CapacityPools];
  int refused_classes[CapacityPools][CapacityClasses];
  int refused_unexplained;
  int refused_lengths[2][129];
  bit first_refusal_seen;
  longint first_refusal_free[CapacityPools];
  longint first_refusal_listed[CapacityPools];
  longint first_refusal_never_used[CapacityPools];

  // Model-only replay: classes each pool could not supply, first refused insert
  int replay_short_classes[CapacityPools][CapacityClasses];
  longint first_refusal_insert;
  longint replay_doubled;
  int replay_list;

  // Lookup load while timing
  longint ready_cycles;
  longint accepted_keys;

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
      if (!env.sys.rst_n) continue;
      if (env.cmd.tvalid && env.cmd.tready && env.cmd.tlast) last_beats.push_back(env.sys.cycle);
      if (env.key.key_ready) begin
        ready_cycles++;
        if (env.key.key_valid) accepted_keys++;
      end
      if (env.cpl.tvalid && env.cpl.tready) completion(env.cpl.tdata);
    end
  endtask

  // Keep the silent sink from holding every lookup of a long run
  task trim_sink();
    forever begin
      env.cycles(4096);
      sink.unchecked.delete();
      sink.presented.delete();
      sink.last_beat.delete();
      sink.failed = 0;
      sink.passed = 0;
    end
  endtask

  function void completion(bit [63:0] data);
    capacity_command c;
    int status = int'(data[19:16]);
    int cycles = int'(data[47:32]);
    longint started;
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

    // Update time from the last beat, or the previous completion if later
    started = (last_beats.size() > 0) ? last_beats.pop_front() : env.sys.cycle;
    if (previous_completion > started) started = previous_completion;
    previous_completion = env.sys.cycle;
    // Insert: OK stores the route, NO_SPACE is counted
    if (c.opcode == OpRouteInsert) begin
      if (status == StatusOk) begin
        env.scoreboard.pass();
        usage.insert(r);
        live[r.v6].push_back(c.route);
        keys.live[r.v6].push_back(c.route);
        stored[r.v6]++;
      end else begin
        string text = $sformatf(
            "ROUTE_INSERT vrf %0d %s %0h/%0d completed with %s",
            r.vrf,
            r.v6 ? "v6" : "v4",
            r.prefix,
            r.length,
            status_name(
                status
            )
        );
        if (status == StatusNoSpace) begin
          refusals++;
          phase_refusals++;
          refused.push_back(c.route);
          note_refusal(c.route);
          if (refusal_fails) env.scoreboard.fail(text);
        end else env.scoreboard.fail(text);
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
        forget(keys.live[r.v6], c.route);
      end else live[r.v6].push_back(c.route);
    end

    if (timing) begin
      int elapsed = int'(env.sys.cycle - started);
      int change = int'(trie_change(c.opcode, status));
      timed_updates++;
      update_sum += elapsed;
      if (elapsed > update_max) update_max = elapsed;
      change_count[change]++;
      change_sum[change] += elapsed;
      change_cycle_sum[change] += cycles;
      if (elapsed > change_max[change]) change_max[change] = elapsed;
      if (cycles > change_cycle_max[change]) change_cycle_max[change] = cycles;
    end
    ->completion_seen;
  endfunction

  // What a completed command did to the canonical trie, from its shapes before and after
  function capacity_change_e trie_change(bit [7:0] opcode, int status);
    if (opcode == OpRouteInsert) begin
      if (status != StatusOk) return ChangeRefused;
      case (usage.last_split)
        SkipSplitOwn: return ChangeSplitOwn;
        SkipSplitMiddle: return ChangeSplitMiddle;
        SkipSplitLast: return ChangeSplitLast;
        SkipSplitInside: return ChangeSplitInside;
        default: return ChangeInsert;
      endcase
    end
    if (status != StatusOk) return ChangeDelete;
    case (usage.last_merge)
      SkipMergeNeither: return ChangeMergeNeither;
      SkipMergeAbove: return ChangeMergeAbove;
      SkipMergeBelow: return ChangeMergeBelow;
      SkipMergeBoth: return ChangeMergeBoth;
      default: return ChangeDelete;
    endcase
  endfunction

  // Keep the blocks a refused insert needed and the shadow of the pools it met
  function void note_refusal(int route);
    capacity_route   r = route_set.routes[route];
    capacity_refusal record;
    record.route = route;
    usage.plan_insert(r.v6, r.vrf, r.length, r.prefix);
    foreach (record.need_class[p]) begin
      record.need_class[p] = -1;
      record.shadow_short[p] = 1'b0;
      record.needed_then[p] = usage.needed[p];
      record.listed_then[p] = usage.listed_words(p);
      record.never_used_then[p] = usage.never_used(p);
    end
    foreach (usage.taken[i]) begin
      int pool = usage.taken[i].pool;
      record.need_class[pool]   = fhd_trie_usage::class_index(usage.taken[i].entries);
      record.shadow_short[pool] = !usage.can_supply(pool, record.need_class[pool]);
    end
    pending_refusals.push_back(record);
    ->refusal_noted;
  endfunction

  // Judge each refusal at the next quiet point. Issue stops, the window drains and every
  // unlinked block is released, then POOL_FREE is read. The words that the commands completed
  // since the refusal took or freed are taken back out, so the free words are those the
  // refused insert met.
  task settle_refusals();
    longint free_words[CapacityPools];
    forever begin
      while (pending_refusals.size() == 0) @(refusal_noted);
      holding = 1'b1;
      while (completed < issued) @(completion_seen);
      env.cycles(96);
      read_pools(free_words);
      foreach (free_words[p])
      env.scoreboard.check(free_words[p] == reset_free[p] - usage.needed[p], $sformatf(
                           "POOL_FREE[%0d] reads %0d after a refusal, the canonical trie leaves %0d",
                           p,
                           free_words[p],
                           reset_free[p] - usage.needed[p]
                           ));
      while (pending_refusals.size() > 0) begin
        capacity_refusal record = pending_refusals.pop_front();
        longint free_then[CapacityPools];
        foreach (free_then[p])
        free_then[p] = free_words[p] + usage.needed[p] - record.needed_then[p];
        judge_refusal(record, free_then);
      end
      holding = 1'b0;
    end
  endtask

  // Which pools could not supply the block: short of words at the ports, or with no block of
  // the class or larger in the shadow of the free lists
  function void judge_refusal(capacity_refusal record, longint free_then[CapacityPools]);
    capacity_route r = route_set.routes[record.route];
    string text = "";
    bit explained = 1'b0;
    refusals_settled++;
    refused_lengths[r.v6][r.length]++;
    foreach (record.need_class[p]) begin
      int size_class = record.need_class[p];
      int words;
      bit short_words;
      string verdict;
      if (size_class < 0) continue;
      words = CapacityClassWords[size_class];
      short_words = free_then[p] < words;
      refused_need[p]++;
      refused_classes[p][size_class]++;
      if (short_words) refused_short[p]++;
      if (record.shadow_short[p]) refused_shadow[p]++;
      if (short_words || record.shadow_short[p]) explained = 1'b1;
      if (short_words) verdict = " (short of words)";
      else if (record.shadow_short[p]) verdict = " (no block of the class or larger)";
      else verdict = "";
      text = {
        text,
        $sformatf(
            " pool %0d class %0d, POOL_FREE %0d, listed %0d, never used %0d%s;",
            p,
            words,
            free_then[p],
            record.listed_then[p],
            record.never_used_then[p],
            verdict
        )
      };
    end
    if (!explained) refused_unexplained++;
    if (!first_refusal_seen) begin
      first_refusal_seen = 1'b1;
      first_refusal_free = free_then;
      first_refusal_listed = record.listed_then;
      first_refusal_never_used = record.never_used_then;
    end
    if (refusals_settled <= CapacityRefusalsShown)
      progress(
          $sformatf(
          "NO_SPACE for vrf %0d %s %0h/%0d:%s", r.vrf, r.v6 ? "v6" : "v4", r.prefix, r.length, text
          ));
  endfunction

  // Drop one route from a key list
  static function void forget(ref int list[$], int route);
    foreach (list[i])
    if (list[i] == route) begin
      list[i] = list[list.size()-1];
      void'(list.pop_back());
      return;
    end
  endfunction

  // Queue one route command once the window has room
  task issue(bit [7:0] opcode, int route);
    capacity_route r = route_set.routes[route];
    capacity_command c;
    fhd_command packet;
    while (issued - completed >= window) @(completion_seen);
    while (holding) @(posedge env.sys.clk);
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

  // Read every POOL_FREE
  task read_pools(output longint free_words[CapacityPools]);
    bit [31:0] data;
    for (int p = 0; p < CapacityPools; p++) begin
      env.axil_read(RegPoolFree + 12'(4 * p), data);
      free_words[p] = longint'(data);
    end
  endtask

  // Sample POOL_FREE while loading and keep the lowest of each pool
  task sample_pools();
    longint free_words[CapacityPools];
    forever begin
      wait (sampling);
      read_pools(free_words);
      samples++;
      latest_free = free_words;
      foreach (free_words[p]) if (free_words[p] < lowest_free[p]) lowest_free[p] = free_words[p];
      env.cycles(sample_period);
    end
  endtask

  function void start_phase();
    phase_refusals = 0;
    refusals_settled = 0;
    refused_unexplained = 0;
    first_refusal_seen = 1'b0;
    foreach (refused_need[p]) begin
      refused_need[p]   = 0;
      refused_short[p]  = 0;
      refused_shadow[p] = 0;
    end
    foreach (refused_classes[p, c]) refused_classes[p][c] = 0;
    foreach (refused_lengths[f, l]) refused_lengths[f][l] = 0;
    foreach (change_count[k]) begin
      change_count[k] = 0;
      change_sum[k] = 0;
      change_max[k] = 0;
      change_cycle_sum[k] = 0;
      change_cycle_max[k] = 0;
    end
    phase_commands = 0;
    phase_cycle_sum = 0;
    phase_cycle_max = 0;
    lowest_free = reset_free;
    latest_free = reset_free;
    samples = 0;
    wall_start = wall_seconds();
    cycle_start = env.sys.cycle;
  endfunction

  function void show_progress(string what, longint done, longint total);
    string peaks = "";
    real   elapsed = wall_seconds() - wall_start;
    real   rate = (elapsed > 0.0) ? real'(env.sys.cycle - cycle_start) / elapsed : 0.0;
    real   left = (done > 0) ? elapsed * real'(total - done) / real'(done) : 0.0;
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
    foreach (lowest_free[p]) peaks = {peaks, $sformatf(" %0d", reset_free[p] - lowest_free[p])};
    progress($sformatf("peak use per pool so far, %0d samples:%s", samples, peaks));
    peaks = "";
    foreach (latest_free[p])
    peaks = {peaks, $sformatf(" %0d/%0d", reset_free[p] - latest_free[p], usage.needed[p])};
    progress($sformatf("in use at the latest sample and needed by the live arrays:%s", peaks));
  endfunction

  // Insert routes in the given order while sampling the pools
  task load(string what, int order[$]);
    int step = (order.size() / 50 > 1000) ? order.size() / 50 : 1000;
    start_phase();
    progress($sformatf("%s: %0d inserts", what, order.size()));
    sampling = 1'b1;
    foreach (order[i]) begin
      issue(OpRouteInsert, order[i]);
      if ((i + 1) % step == 0) show_progress(what, i + 1, order.size());
    end
    drain();
    sampling = 1'b0;
    show_progress(what, order.size(), order.size());
  endtask

  // Push the load through the canonical trie and the shadow of the free lists, without the
  // block. Commands go one at a time and every block a command unlinks is released before the
  // next one. The block instead releases 64 cycles after publishing with several commands in
  // flight, and an insert that a waiting block would serve waits for it.
  task replay_load(string what, int order[$]);
    int step = (order.size() / 50 > 1000) ? order.size() / 50 : 1000;
    string list_name;
    start_phase();
    usage.set_pools(reset_free);
    foreach (replay_short_classes[p, c]) replay_short_classes[p][c] = 0;
    first_refusal_insert = 0;
    replay_doubled = 0;

    // Open the list of refused inserts if one is asked for
    replay_list = 0;
    if ($value$plusargs("replay_list=%s", list_name)) begin
      replay_list = $fopen(list_name, "w");
      env.scoreboard.check(replay_list != 0, $sformatf("cannot open %s", list_name));
      if (replay_list != 0) progress($sformatf("listing every predicted refusal in %s", list_name));
    end

    progress($sformatf("%s: %0d inserts, one at a time, through the model alone", what, order.size()
             ));
    foreach (order[i]) begin
      capacity_route r = route_set.routes[order[i]];
      bit [CapacityPools-1:0] short;
      bit doubled;
      if (usage.try_insert(r, short, doubled)) begin
        live[r.v6].push_back(order[i]);
        stored[r.v6]++;
      end else begin
        refused.push_back(order[i]);
        replay_refusal(i + 1, r, short);
      end
      if (doubled) replay_doubled++;
      if ((i + 1) % step == 0) replay_progress(what, i + 1, order.size());
    end
    if (order.size() % step != 0) replay_progress(what, order.size(), order.size());
    if (replay_list != 0) $fclose(replay_list);
    report_replay(what, order.size());
  endtask

  // Churn through the model alone: delete a random live route, then insert a spare one of the
  // same family. The deleted route becomes a spare only after the insert has drawn its own.
  task replay_churn(string what, int pairs);
    int step = (pairs / 20 > 500) ? pairs / 20 : 500;
    start_phase();
    first_refusal_insert = 0;
    replay_doubled = 0;
    foreach (replay_short_classes[p, c]) replay_short_classes[p][c] = 0;
    progress($sformatf(
             "%s: %0d delete and insert pairs, one command at a time, through the model alone",
             what,
             pairs
             ));
    for (int i = 0; i < pairs; i++) begin
      bit v6 = $urandom_range(stored[0] + stored[1] - 1) >= stored[0];
      int gone;
      int route;
      capacity_route r;
      bit [CapacityPools-1:0] short;
      bit doubled;
      if (live[v6].size() == 0 || spare[v6].size() == 0) v6 = !v6;
      if (live[v6].size() == 0 || spare[v6].size() == 0) break;

      // Delete, drawing the reserve if it must
      gone = take_random(live[v6]);
      usage.remove(route_set.routes[gone]);
      stored[v6]--;

      // Insert a spare, or count its refusal
      route = take_random(spare[v6]);
      r = route_set.routes[route];
      if (usage.try_insert(r, short, doubled)) begin
        live[v6].push_back(route);
        stored[v6]++;
      end else begin
        spare[v6].push_back(route);
        replay_refusal(i + 1, r, short);
      end
      spare[v6].push_back(gone);
      if (doubled) replay_doubled++;
      if ((i + 1) % step == 0) replay_progress(what, i + 1, pairs);
    end
    if (pairs % step != 0) replay_progress(what, pairs, pairs);
    report_replay(what, pairs);
  endtask

  // Spare routes for churn, from the same rule as the table
  function void make_spares();
    int first_spare = route_set.routes.size();
    route_set.generate_routes(scaled(CapacityRatedV4, 100 - load_percent), scaled(
                              CapacityRatedV6, 100 - load_percent));
    for (int i = first_spare; i < route_set.routes.size(); i++)
    spare[route_set.routes[i].v6].push_back(i);
    progress($sformatf("%0d spare routes for churn", route_set.routes.size() - first_spare));
  endfunction

  function void replay_progress(string what, longint done, longint total);
    string text = "";
    progress($sformatf(
             "%s %0d of %0d, %0d stored, %0d refused, %0.0f s so far",
             what,
             done,
             total,
             stored[0] + stored[1],
             refusals,
             wall_seconds() - wall_start
             ));
    foreach (usage.needed[p]) text = {text, $sformatf(" %0d", usage.needed[p])};
    progress($sformatf("words in use per pool:%s", text));
  endfunction

  // Count one predicted refusal by pool, block class and prefix length
  function void replay_refusal(longint insert, capacity_route r, bit [CapacityPools-1:0] short);
    string text = "";
    refusals++;
    phase_refusals++;
    refusals_settled++;
    refused_lengths[r.v6][r.length]++;
    foreach (usage.taken[i]) begin
      int pool = usage.taken[i].pool;
      int size_class = fhd_trie_usage::class_index(usage.taken[i].entries);
      longint free_words = reset_free[pool] - usage.needed[pool];
      refused_need[pool]++;
      refused_classes[pool][size_class]++;
      if (free_words < CapacityClassWords[size_class]) refused_short[pool]++;
      if (short[pool]) begin
        refused_shadow[pool]++;
        replay_short_classes[pool][size_class]++;
      end
      text = {
        text,
        $sformatf(
            " pool %0d class %0d, free %0d, listed %0d, never used %0d%s;",
            pool,
            CapacityClassWords[size_class],
            free_words,
            usage.listed_words(
                pool
            ),
            usage.never_used(
                pool
            ),
            short[pool] ? " (no block of the class or larger)" : ""
        )
      };
    end
    if (short == '0) refused_unexplained++;
    if (replay_list != 0)
      $fdisplay(
          replay_list,
          "%0d vrf %0d %s %0h/%0d short %03h",
          insert,
          r.vrf,
          r.v6 ? "v6" : "v4",
          r.prefix,
          r.length,
          short
      );
    if (!first_refusal_seen) begin
      first_refusal_seen   = 1'b1;
      first_refusal_insert = insert;
      foreach (first_refusal_free[p]) begin
        first_refusal_free[p] = reset_free[p] - usage.needed[p];
        first_refusal_listed[p] = usage.listed_words(p);
        first_refusal_never_used[p] = usage.never_used(p);
      end
    end
    if (refusals_settled <= CapacityRefusalsShown)
      progress($sformatf(
               "predicted NO_SPACE at insert %0d, vrf %0d %s %0h/%0d:%s",
               insert,
               r.vrf,
               r.v6 ? "v6" : "v4",
               r.prefix,
               r.length,
               text
               ));
  endfunction

  // Predicted refusals of the replay, with the shadow checked against its own counts
  function void report_replay(string what, int inserts);
    longint free_words[CapacityPools];
    foreach (free_words[p]) begin
      free_words[p] = reset_free[p] - usage.needed[p];
      if (usage.outgrown_at[p] != 0) continue;
      env.scoreboard.check(usage.never_used(p) + usage.listed_words(p) == free_words[p], $sformatf(
                           "pool %0d: shadow holds %0d never-used and %0d listed words, %0d are free",
                           p,
                           usage.never_used(
                               p
                           ),
                           usage.listed_words(
                               p
                           ),
                           free_words[p]
                           ));
    end
    env.scoreboard.check(
        usage.shadow_misses == 0, $sformatf(
        "%0d blocks of accepted commands were not in the shadow", usage.shadow_misses));
    env.scoreboard.check(
        usage.owner_mismatches == 0, $sformatf(
        "%0d commands took or freed other blocks than the trie shape", usage.owner_mismatches));
    foreach (usage.pools[p]) begin
      longint faults = usage.pool_faults(p);
      env.scoreboard.check(
          faults == 0, $sformatf(
          "pool %0d: %0d faults in the shadow's live, free and reserve blocks", p, faults));
      env.scoreboard.check(usage.pools[p].reserve_whole(), $sformatf(
                           "pool %0d: reserve not whole after the %s", p, what));
      env.scoreboard.check(usage.pools[p].reserve_words() == capacity_reserve(p), $sformatf(
                           "pool %0d: shadow reserve %0d words, the specification's %0d",
                           p,
                           usage.pools[p].reserve_words(),
                           capacity_reserve(
                               p
                           )
                           ));
    end
    $display("");
    $display("== Predicted refusals of the %s, %0d percent load, scale %0d percent ==", what,
             load_percent, scale_percent);
    $display("Model only: one command at a time, every unlinked block released before the next.");
    $display("Allocation policy: %s", fhd_trie_usage::policy_name());
    $display("Routes stored: %0d IPv4, %0d IPv6, %0d in all", stored[0], stored[1],
             stored[0] + stored[1]);
    $display("Predicted NO_SPACE refusals: %0d of %0d inserts", phase_refusals, inserts);
    if (first_refusal_seen)
      $display("First predicted refusal: insert %0d of %0d", first_refusal_insert, inserts);
    $display("Inserts that asked one pool for two blocks: %0d", replay_doubled);
    begin
      string text = "";
      for (int p = 0; p < CapacityPools; p++) text = {text, $sformatf(" %0d", refused_shadow[p])};
      $display("Replay NO_SPACE by pool 0 to 11, %s:%s (total %0d)", what, text, refusals_settled);
      if (fhd_trie_usage::outgrow) begin
        text = "";
        for (int p = 0; p < CapacityPools; p++)
        text = {text, $sformatf(" %0d", usage.outgrown_at[p])};
        $display("Replay outgrown at command, pool 0 to 11, %s:%s", what, text);
      end
    end
    $display("");
    $display("== Predicted refusals by pool and block class, %s ==", what);
    if (phase_refusals == 0) $display("No refusal predicted.");
    else begin
      $display("refused: the pool had no free block of the class or larger and too few never-used");
      $display("words. size class:refusals lists the blocks it could not supply.");
      $display("pool  refused  size class:refusals");
      for (int p = 0; p < CapacityPools; p++) begin
        string classes = "";
        for (int c = 0; c < CapacityClasses; c++)
        if (replay_short_classes[p][c] > 0)
          classes = {
            classes, $sformatf(" %0d:%0d", CapacityClassWords[c], replay_short_classes[p][c])
          };
        $display("%4d  %7d %s", p, refused_shadow[p], classes);
      end
    end
    $display("");
    $display("== Words per pool at the end of the %s ==", what);
    $display("pool  declared   in use  high water    free   listed  never used");
    for (int p = 0; p < CapacityPools; p++)
    $display(
        "%4d  %8d  %7d  %10d  %6d  %7d  %10d",
        p,
        pool_words[p],
        usage.needed[p],
        usage.high_water(
            p
        ),
        free_words[p],
        usage.listed_words(
            p
        ),
        usage.never_used(
            p
        )
    );
    $display("Free blocks per pool (words:blocks):");
    for (int p = 1; p < CapacityPools; p++) $display("%4d %s", p, usage.pools[p].list_summary());
    $display("In the tables below, POOL_FREE stands for the free words of the model.");
    $display("");
    report_refusals(what, free_words);
    $fflush();
  endfunction

  // Delete a random live route and insert a spare one of the same family, at full lookup load
  task churn_routes(int pairs);
    int step = (pairs / 20 > 500) ? pairs / 20 : 500;
    longint ready_before;
    longint keys_before;
    start_phase();
    progress($sformatf("churn: %0d delete and insert pairs at full lookup load", pairs));
    env.key_monitor.scoreboard = sink;
    env.res_monitor.scoreboard = sink;
    env.start_traffic(0, keys);
    env.cycles(200);
    ready_before = ready_cycles;
    keys_before = accepted_keys;
    timing = 1'b1;
    sampling = 1'b1;
    for (int i = 0; i < pairs; i++) begin
      bit v6 = $urandom_range(stored[0] + stored[1] - 1) >= stored[0];
      if (live[v6].size() == 0 || spare[v6].size() == 0) v6 = !v6;
      if (live[v6].size() == 0 || spare[v6].size() == 0) break;
      issue(OpRouteDelete, take_random(live[v6]));
      issue(OpRouteInsert, take_random(spare[v6]));
      if ((i + 1) % step == 0) show_progress("churn pairs", i + 1, pairs);
    end
    drain();
    timing   = 1'b0;
    sampling = 1'b0;
    progress($sformatf(
             "lookup load: %0d keys accepted in %0d ready cycles",
             accepted_keys - keys_before,
             ready_cycles - ready_before
             ));
    env.scoreboard.check(accepted_keys - keys_before >= ready_cycles - ready_before - 16,
                         "lookups were not offered in every ready cycle during churn");
    env.stop_traffic();
    env.cycles(200);
    env.key_monitor.scoreboard = env.scoreboard;
    env.res_monitor.scoreboard = env.scoreboard;
    sink.pending.delete();
    sink.unchecked.delete();
    show_progress("churn pairs", pairs, pairs);
  endtask

  // Per-pool table: declared words, peak use, free and listed words
  task report_pools(string label);
    longint free_words[CapacityPools];
    longint in_use[CapacityPools];
    longint used_bits = 0;
    longint sized_bits = 0;
    longint counted[CapacityPools];
    int skips[CapacitySkipMax+1];
    string text = "";
    int routes = stored[0] + stored[1];

    // Let refusals be judged and deferred frees be released
    while (pending_refusals.size() > 0 || holding) @(posedge env.sys.clk);
    env.cycles(256);
    read_pools(free_words);
    foreach (free_words[p]) if (free_words[p] < lowest_free[p]) lowest_free[p] = free_words[p];

    // Every live block has its class size, so the free words follow from the canonical trie
    foreach (free_words[p])
      env.scoreboard.check(free_words[p] == reset_free[p] - usage.needed[p], $sformatf(
                           "POOL_FREE[%0d] reads %0d, the canonical trie of the live routes leaves %0d",
                           p,
                           free_words[p],
                           reset_free[p] - usage.needed[p]
                           ));
    env.expect_register(RegRoutesV4, stored[0], "ROUTES_V4");
    env.expect_register(RegRoutesV6, stored[1], "ROUTES_V6");

    $display("");
    $display("== %s, scale %0d percent ==", label, scale_percent);
    $display("Routes stored: %0d IPv4, %0d IPv6, %0d in all", stored[0], stored[1], routes);
    $display("NO_SPACE refusals: %0d in this phase, %0d in the run", phase_refusals, refusals);
    if (phase_commands > 0)
      $display(
          "Execution cycles per command (completion field): mean %0.1f, max %0d over %0d commands",
          real'(phase_cycle_sum) / real'(phase_commands),
          phase_cycle_max,
          phase_commands
      );
    $display("Words per pool. peak use: POOL_FREE after reset less its lowest of %0d samples.",
             samples);
    $display("needed: live arrays at their size classes. high water and listed: testbench shadow");
    $display("of the words taken from the never-used region and of the words on the free lists.");
    $display("sized: peak use plus reserve plus the largest block of one update (level 0 fixed).");
    $display(
        "pool  declared  reserve  peak use  in use    free   needed  high water   listed     sized");
    for (int p = 0; p < CapacityPools; p++) begin
      longint peak = reset_free[p] - lowest_free[p];
      longint sized = (p == 0) ? CapacityRootRows : peak + capacity_reserve(
          p
      ) + capacity_working(
          p
      );
      in_use[p] = reset_free[p] - free_words[p];
      used_bits += in_use[p] * capacity_row_bits(p);
      sized_bits += sized * capacity_row_bits(p);
      $display("%4d  %8d  %7d  %8d  %6d  %6d  %7d  %10d  %7d  %8d", p, pool_words[p],
               capacity_reserve(p), peak, in_use[p], free_words[p], usage.needed[p],
               usage.high_water(p), usage.listed_words(p), sized);
    end
    $display("Sized pools: %0d bits, %0.2f bits per route at 90 percent of rated (limit %0d bits)",
             sized_bits, real'(sized_bits) / real'(CapacityBudgetRoutes), CapacityBudgetBits);
    if (routes > 0)
      $display(
          "Node and result bits in use per stored route: %0d bits / %0d routes = %0.2f bits",
          used_bits,
          routes,
          real'(used_bits) / real'(routes)
      );
    usage.shape_words(counted, skips);
    for (int m = 1; m <= CapacitySkipMax; m++) text = {text, $sformatf(" %0d:%0d", m, skips[m])};
    $display("Skip rows of the canonical trie by length in levels:%s", text);
    $display("");
    report_refusals(label, free_words);
    $fflush();
  endtask

  // Refusals by pool and by prefix length, and the free and listed words per pool
  function void report_refusals(string label, longint free_words[CapacityPools]);
    $display("== NO_SPACE refusals by pool, %s ==", label);
    if (phase_refusals == 0) $display("No refusal in this phase.");
    else begin
      $display(
          "Refusals judged: %0d of %0d. needed: refusals whose insert needed a block in the pool.",
          refusals_settled, phase_refusals);
      $display("short: POOL_FREE at the refusal was under the block's class words. no block: the");
      $display(
          "shadow lists no free block of the class or larger and has too few never-used words.");
      $display("pool  needed  short  no block  classes needed (class:refusals)");
      for (int p = 0; p < CapacityPools; p++) begin
        string classes = "";
        for (int c = 0; c < CapacityClasses; c++)
        if (refused_classes[p][c] > 0)
          classes = {classes, $sformatf(" %0d:%0d", CapacityClassWords[c], refused_classes[p][c])};
        $display("%4d  %6d  %5d  %8d %s", p, refused_need[p], refused_short[p], refused_shadow[p],
                 classes);
      end
      $display("Refusals that no pool explains, short or without a block: %0d",
               refused_unexplained);
    end
    $display("");
    $display("== NO_SPACE refusals by prefix length, %s ==", label);
    for (int f = 0; f < 2; f++) begin
      string text = "";
      int total = 0;
      for (int l = 0; l <= 128; l++)
      if (refused_lengths[f][l] > 0) begin
        text = {text, $sformatf(" /%0d:%0d", l, refused_lengths[f][l])};
        total += refused_lengths[f][l];
      end
      $display("%s: %0d refused%s", f ? "IPv6" : "IPv4", total, text);
    end
    $display("");
    $display("== Free and listed words per pool, %s ==", label);
    $display("free: POOL_FREE. listed: free words on the free lists of the shadow. never used: the");
    $display("rest of POOL_FREE.");
    if (!first_refusal_seen) begin
      $display("No refusal in this phase.");
      $display("pool    free now    listed  never used");
      for (int p = 0; p < CapacityPools; p++)
      $display(
          "%4d  %10d  %8d  %10d",
          p,
          free_words[p],
          usage.listed_words(
              p
          ),
          free_words[p] - usage.listed_words(
              p
          )
      );
    end else begin
      $display(
          "pool  free at first refusal    listed  never used    free now    listed  never used");
      for (int p = 0; p < CapacityPools; p++)
      $display(
          "%4d  %21d  %8d  %10d  %10d  %8d  %10d",
          p,
          first_refusal_free[p],
          first_refusal_listed[p],
          first_refusal_never_used[p],
          free_words[p],
          usage.listed_words(
              p
          ),
          free_words[p] - usage.listed_words(
              p
          )
      );
    end
    $display("Blocks of accepted inserts that the shadow could not supply: %0d",
             usage.shadow_misses);
    $display("");
  endfunction

  // Update time of each kind of trie change during churn
  function void report_change_times();
    longint splits = 0;
    longint split_sum = 0;
    int split_max = 0;
    longint merges = 0;
    longint merge_sum = 0;
    int merge_max = 0;
    string names[CapacityChanges] = '{
        "insert, no skip row split",
        "insert, split at the skip row's own level",
        "insert, split inside the chain",
        "insert, split at the chain's last level",
        "insert, prefix ending inside the chain",
        "insert refused with NO_SPACE",
        "delete, no chain merged",
        "delete, merge with no skip row beside it",
        "delete, merge with the skip row above",
        "delete, merge with the skip row below",
        "delete, merge with skip rows above and below"
    };
    $display("");
    $display("== Route update time by trie change at full lookup load, %0d churn commands ==",
             timed_updates);
    $display(
        "update: last beat (or previous completion) to completion. execution: completion field.");
    $display("commands  mean update  max update  mean execution  max execution  change");
    for (int k = 0; k < CapacityChanges; k++) begin
      show_change(names[k], change_count[k], change_sum[k], change_max[k], change_cycle_sum[k],
                  change_cycle_max[k]);
      if (k >= ChangeSplitOwn && k <= ChangeSplitInside) begin
        splits += change_count[k];
        split_sum += change_sum[k];
        if (change_max[k] > split_max) split_max = change_max[k];
      end
      if (k >= ChangeMergeNeither) begin
        merges += change_count[k];
        merge_sum += change_sum[k];
        if (change_max[k] > merge_max) merge_max = change_max[k];
      end
    end
    $display("Inserts that split a skip row: %0d, update mean %0.1f, max %0d cycles", splits,
             (splits > 0) ? real'(split_sum) / real'(splits) : 0.0, split_max);
    $display("Deletes that merged a chain: %0d, update mean %0.1f, max %0d cycles", merges,
             (merges > 0) ? real'(merge_sum) / real'(merges) : 0.0, merge_max);
    $display("");
  endfunction

  static function void show_change(string name, longint count, longint sum, int most,
                                   longint cycle_sum, int cycle_most);
    real mean = (count > 0) ? real'(sum) / real'(count) : 0.0;
    real cycle_mean = (count > 0) ? real'(cycle_sum) / real'(count) : 0.0;
    $display("%8d  %11.1f  %10d  %14.1f  %13d  %s", count, mean, most, cycle_mean, cycle_most,
             name);
  endfunction

  // Figure of merit at the declared sizes, and the host table beside it
  function void report_budget();
    report_figure("Figure of merit at the declared sizes", pool_words);
  endfunction

  // Route update time against the limits
  function void report_update_time();
    real mean = (timed_updates > 0) ? real'(update_sum) / real'(timed_updates) : 0.0;
    $display("");
    $display("== Route update time at full lookup load, %0d churn commands ==", timed_updates);
    $display(
        "Update time, last beat (or previous completion) to completion: mean %0.1f cycles (limit 400), max %0d cycles (limit 2000)",
        mean, update_max);
    $display("");
    env.scoreboard.check(timed_updates > 0, "no route update timed");
    env.scoreboard.check(mean <= 400.0, $sformatf(
                         "mean route update time %0.1f cycles is over 400", mean));
    env.scoreboard.check(update_max <= 2000, $sformatf(
                         "route update took %0d cycles, over 2000", update_max));
  endfunction

  // Look up a sample of the table and check every result against the reference model
  task spot_check(string label);
    int checked = 0;
    route_entry grouped[int][$];
    fhd_random draw = new(table_seed, 12);
    longint failed_before = env.scoreboard.failed;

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
      checked++;
    end
    env.wait_quiet();
    progress($sformatf(
             "%s: %0d lookups checked against the model, %0d failed",
             label,
             checked,
             env.scoreboard.failed - failed_before
             ));

    // Keep the bulk commands away from the reference model again
    env.model.routes.delete();
    env.cmd_monitor.scoreboard = sink;
    env.cpl_monitor.scoreboard = sink;
  endtask

  // Words each pool needs for the whole table, from the trie shape alone
  function void report_needed(int order[$]);
    fhd_trie_usage shape = new();
    fhd_trie_usage family[2];
    longint counted[CapacityPools];
    int skips[CapacitySkipMax+1];
    longint needed_bits = 0;
    string text = "";
    family[0] = new();
    family[1] = new();
    foreach (order[i]) begin
      capacity_route r = route_set.routes[order[i]];
      shape.insert(r);
      family[r.v6].insert(r);
    end

    // Check the running count of every command's blocks against the finished shape
    shape.shape_words(counted, skips);
    foreach (counted[p])
    env.scoreboard.check(counted[p] == shape.needed[p], $sformatf(
                         "pool %0d: blocks of the commands add up to %0d words, the shape needs %0d",
                         p,
                         shape.needed[p],
                         counted[p]
                         ));
    for (int m = 1; m <= CapacitySkipMax; m++) text = {text, $sformatf(" %0d:%0d", m, skips[m])};
    $display("");
    $display("== Trie shape of the table in %s order, scale %0d percent ==",
             random_load ? "random" : "prefix", scale_percent);
    $display("Skip rows by length in levels:%s", text);
    // Report the words the shape needs. The declared sizes come from the replay at those sizes,
    // because the shadow's high water in an unbounded pool never splits a block.
    $display("pool  declared   needed     IPv4     IPv6");
    for (int p = 0; p < CapacityPools; p++) begin
      needed_bits += shape.needed[p] * capacity_row_bits(p);
      $display("%4d  %8d  %7d  %7d  %7d", p, pool_words[p], shape.needed[p], family[0].needed[p],
               family[1].needed[p]);
    end
    $display("Bits of the needed words: %0d (%0.2f per route, limit %0d)", needed_bits,
             real'(needed_bits) / real'(CapacityBudgetRoutes), CapacityBitsPerRoute);
    $display("");
  endfunction

  // Bits of the node and result memories at the given rows, real and padded to tiles
  function void report_figure(string label, longint rows[CapacityPools]);
    longint declared_bits = 0;
    longint padded_bits = 0;
    real per_route;
    $display("");
    $display("== %s ==", label);
    $display("pool     rows  bits/row       bits  ASAP7 padded bits");
    for (int p = 0; p < CapacityPools; p++) begin
      longint bits = rows[p] * capacity_row_bits(p);
      longint padded = capacity_padded_bits(rows[p], capacity_row_bits(p));
      declared_bits += bits;
      padded_bits += padded;
      $display("%4d  %7d  %8d  %9d  %17d", p, rows[p], capacity_row_bits(p), bits, padded);
    end
    per_route = real'(declared_bits) / real'(CapacityBudgetRoutes);
    $display("Node and result SRAM, rows times row width: %0d bits (limit %0d)", declared_bits,
             CapacityBudgetBits);
    $display("Node and result SRAM, padded to ASAP7 fakeram tiles: %0d bits", padded_bits);
    $display(
        "Bits per route at 90 percent of rated capacity: %0d bits / %0d routes = %0.2f (limit %0d)",
        declared_bits, CapacityBudgetRoutes, per_route, CapacityBitsPerRoute);
    $display("Padded bits per route at 90 percent of rated capacity: %0.2f",
             real'(padded_bits) / real'(CapacityBudgetRoutes));
    $display("Host table bits per host route: %0d bits / %0d host routes = %0.2f", CapacityHostBits,
             CapacityHostRoutes, real'(CapacityHostBits) / real'(CapacityHostRoutes));
    if (scale_percent != 100)
      $display(
          "The tables were loaded at scale %0d percent, so the load does not show the rating.",
          scale_percent
      );
    $display("");
    env.scoreboard.check(declared_bits <= CapacityBudgetBits, $sformatf(
                         "node and result SRAM %0d bits is over the budget of %0d bits (%0.2f bits per route)",
                         declared_bits,
                         CapacityBudgetBits,
                         per_route
                         ));
  endfunction

  // Allocation policy of the shadow: +alloc_order, +alloc_split and +result_merge
  function void set_policy();
    string text;
    int merge;
    if ($value$plusargs("alloc_order=%s", text))
      case (text)
        "own_bump_smallest": fhd_trie_usage::order = AllocOwnBumpSmallest;
        "bump_own_smallest": fhd_trie_usage::order = AllocBumpOwnSmallest;
        "own_bump_largest": fhd_trie_usage::order = AllocOwnBumpLargest;
        default: env.scoreboard.fail($sformatf("unknown +alloc_order=%s", text));
      endcase
    if ($value$plusargs("alloc_split=%s", text))
      case (text)
        "head":  fhd_trie_usage::tail_part = 1'b0;
        "tail":  fhd_trie_usage::tail_part = 1'b1;
        default: env.scoreboard.fail($sformatf("unknown +alloc_split=%s", text));
      endcase
    if ($value$plusargs("result_merge=%d", merge)) fhd_trie_usage::result_merging = merge != 0;
    if ($test$plusargs("replay_outgrow")) fhd_trie_usage::outgrow = 1'b1;
    progress($sformatf("allocation policy of the shadow: %s", fhd_trie_usage::policy_name()));
  endfunction

  // Declared rows per pool for the replay alone, +replay_rows=ROWS0,...,ROWS11
  function void replay_sizes();
    string text;
    int rows[CapacityPools];
    if (!$value$plusargs("replay_rows=%s", text)) return;
    if ($sscanf(
            text,
            "%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%d,%d",
            rows[0],
            rows[1],
            rows[2],
            rows[3],
            rows[4],
            rows[5],
            rows[6],
            rows[7],
            rows[8],
            rows[9],
            rows[10],
            rows[11]
        ) != 12) begin
      env.scoreboard.fail($sformatf("+replay_rows=%s does not give 12 row counts", text));
      return;
    end
    foreach (rows[p]) begin
      pool_words[p] = rows[p];
      reset_free[p] = rows[p] - capacity_reserve(p);
    end
    usage.set_pools(reset_free);
    progress($sformatf("replay pool rows from +replay_rows: %s", text));
  endfunction

  task run();
    int order[$];
    int count_v4;
    int count_v6;
    fhd_model sink_model;
    void'($value$plusargs("scale=%d", scale_percent));
    void'($value$plusargs("load=%d", load_percent));
    void'($value$plusargs("churn=%d", churn_pairs));
    void'($value$plusargs("spot=%d", spot_keys));
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("table_seed=%d", table_seed));
    set_policy();
    churn_pairs = scaled(churn_pairs, 100);
    count_v4 = scaled(CapacityRatedV4, load_percent);
    count_v6 = scaled(CapacityRatedV6, load_percent);

    // Declared pool sizes from the registers
    read_pools(reset_free);
    foreach (pool_words[p]) pool_words[p] = reset_free[p] + capacity_reserve(p);
    progress("pool words from POOL_FREE after reset plus the reserve");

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
    env.scoreboard.check(
        route_set.routes.size() == count_v4 + count_v6, $sformatf(
        "generator made %0d routes, %0d asked", route_set.routes.size(), count_v4 + count_v6));
    if (random_load) route_set.random_order(0, order);
    else route_set.prefix_order(0, order);

    // Predict the refusals of the load and its churn without loading them
    if ($test$plusargs("replay")) begin
      replay_sizes();
      replay_load(random_load ? "random-order replay" : "prefix-order replay", order);
      if (churn) begin
        make_spares();
        replay_churn("churn replay", churn_pairs);
      end
      report_figure("Figure of merit at the replay's pool sizes", pool_words);
      progress($sformatf("replay done, %0d NO_SPACE refusals predicted", refusals));
      return;
    end

    // Print the words the table needs without loading it
    if ($test$plusargs("model_only")) begin
      report_needed(order);
      report_budget();
      return;
    end

    // The reference model scans every route of a VRF on each command, so the bulk commands
    // bypass it and completions are checked here. A silent sink takes the monitors' events.
    sink_model = new();
    sink = new(sink_model);
    sink.show_limit = 0;
    sink.shown = 1;
    keys = new(env.model, table_seed);
    keys.route_set = route_set;
    env.cmd_monitor.scoreboard = sink;
    env.cpl_monitor.scoreboard = sink;
    usage.set_pools(reset_free);
    fork
      watch_completions();
      sample_pools();
      trim_sink();
      settle_refusals();
    join_none

    // Bulk load and its figures
    load(random_load ? "random-order load" : "prefix-order load", order);
    report_pools($sformatf(
                 "%0d percent load in %s order", load_percent, random_load ? "random" : "prefix"));
    spot_check("after the load");

    // Churn at the same load with spare routes from the same rule
    if (churn) begin
      make_spares();
      churn_routes(churn_pairs);
      report_pools(
          $sformatf(
          "after %0d delete and insert pairs at %0d percent load", churn_pairs, load_percent));
      report_update_time();
      report_change_times();
      spot_check("after churn");
    end

    report_budget();
    env.cmd_monitor.scoreboard = env.scoreboard;
    env.cpl_monitor.scoreboard = env.scoreboard;
    progress($sformatf("done, %0d NO_SPACE refusals", refusals));
  endtask
endclass

function automatic fhd_test_base fhd_capacity_create(string name);
  fhd_test_capacity test;
  case (name)
    "capacity_small": begin
      fhd_test_capacity_small ci_test = new(name);
      return ci_test;
    end
    "capacity_full": begin
      test = new(name);
      test.load_percent = 100;
    end
    "capacity_churn": begin
      test = new(name);
      test.random_load = 1'b1;
      test.churn = 1'b1;
      test.refusal_fails = 1'b0;
    end
    default: return null;
  endcase
  return test;
endfunction

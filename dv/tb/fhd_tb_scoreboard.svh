// Scoreboard

typedef struct {
  key_item key;
  longint  accepted;
  int      lower;
} key_record;

typedef struct {
  key_item    key;
  longint     accepted;
  longint     seen;
  result_item result;
  int         lower;
  int         upper;
} result_record;

// States kept below the floor to name the one a failing result reverted to
localparam int KeptBelowFloor = 32;
localparam int PruneStep = 16;

class fhd_scoreboard;
  fhd_model model;

  // Check counts
  int passed;
  int failed;
  int shown;
  int show_limit = 30;
  bit verbose;

  // Commands in arrival order, command n at index n - 1
  fhd_command commands[$];
  int received;
  longint last_beat[$];
  longint presented[$];
  int completed;

  // Keys waiting for their result, results waiting for their commands
  key_record pending[$];
  result_record unchecked[$];

  // Earliest state the checked results allow, and the result that set it
  int floor;
  longint floor_accepted;
  bit [7:0] floor_tag;
  int below_floor;
  int below_completion;

  // Model history: pruned up to pruned_at, kept from history_from for a test that reads it
  int pruned_at;
  int history_from = Forever;

  // Lookup statistics
  longint accepted_keys;
  longint results_checked;
  int latency_min;
  int latency_max;
  longint dropped_at_reset;
  longint route_hits;
  longint host_hits;
  longint acl_hits;
  int status_counts[16];
  int rules_at_first_spill = -1;
  int moves_total;
  int moves_max;

  // Counters the registers must show
  longint lookups_since_clear;
  int cmd_count;
  int cmd_errors;
  bit [2:0] irq_expected;
  bit [2:0] irq_enable;
  int stash_used;
  bit stash_exact;
  int update_max;

  // Results of keys whose lookup a watched command changes: the last key accepted that still
  // shows the state before it, and the first that shows the state after it
  int watched;
  longint watched_last_before;
  longint watched_first_after;

  // Route update time, from the later of last beat and previous completion
  int route_updates;
  longint route_update_sum;
  int route_update_max;

  function new(fhd_model model);
    this.model = model;
    void'($value$plusargs("show=%d", show_limit));
    verbose = $test$plusargs("verbose");
    latency_min = Forever;
    latency_max = 0;
    reset();
  endfunction

  function void reset();
    model.reset();
    commands.delete();
    received = 0;
    last_beat.delete();
    presented.delete();
    completed = 0;
    dropped_at_reset += pending.size() + unchecked.size();
    pending.delete();
    unchecked.delete();
    floor = 0;
    floor_accepted = 0;
    floor_tag = 0;
    pruned_at = 0;
    if (history_from != Forever) history_from = 0;
    lookups_since_clear = 0;
    cmd_count = 0;
    cmd_errors = 0;
    irq_expected = '0;
    irq_enable = '0;
    stash_used = 0;
    stash_exact = 1'b1;
    update_max = 0;
    rules_at_first_spill = -1;
  endfunction

  function void pass();
    passed++;
  endfunction

  // Follow the results around one command
  function void watch(int command);
    watched = command;
    watched_last_before = -1;
    watched_first_after = -1;
  endfunction

  function void note_watched(result_record record, int at);
    bit [7:0] actions[$];
    result_item shown_before;
    result_item shown_after;
    if (watched < 1 || record.lower >= watched || record.upper < watched) return;
    shown_before = model.lookup(record.key, watched - 1, actions);
    shown_after  = model.lookup(record.key, watched, actions);
    if (result_matches(shown_before, shown_after, actions)) return;
    if (at < watched && record.accepted > watched_last_before)
      watched_last_before = record.accepted;
    if (at >= watched && (watched_first_after < 0 || record.accepted < watched_first_after))
      watched_first_after = record.accepted;
  endfunction

  function void fail(string message);
    failed++;
    if (shown < show_limit) $display("ERROR %s", message);
    if (shown == show_limit) $display("ERROR further errors are counted only");
    shown++;
  endfunction

  function void check(bit condition, string message);
    if (condition) pass();
    else fail(message);
  endfunction

  // Command stream events
  function void expect_command(fhd_command c);
    commands.push_back(c);
    c.index = commands.size();
  endfunction

  function void command_received(longint cycle);
    received++;
    last_beat.push_back(cycle);
  endfunction

  function void completion_presented(longint cycle);
    presented.push_back(cycle);
  endfunction

  function bit idle();
    return completed == commands.size() && pending.size() == 0 && unchecked.size() == 0;
  endfunction

  // Check one completion against the model and advance it
  function void completion(completion_item item, longint cycle);
    fhd_command c;
    int predicted;
    int status;
    bit refused;
    bit capacity;
    string where;
    if (completed >= commands.size()) begin
      fail($sformatf("completion %016h with no command outstanding", item.raw));
      return;
    end
    c = commands[completed];
    completed++;
    predicted = model.predict(c);
    status = int'(item.status);
    status_counts[item.status]++;
    if (verbose) $display("[cycle %0d] completion %016h for %s", cycle, item.raw, c.describe());
    where =
        $sformatf("completion of %s: seen %016h (%s)", c.describe(), item.raw, status_name(status));

    // Status against the model, a capacity failure only in place of OK on an insert
    capacity = predicted == StatusOk && fhd_model::capacity_status(c, status);
    if (status != predicted && !capacity)
      fail($sformatf("%s, model expects %s", where, status_name(predicted)));
    else if (c.expected_status != StatusAny && status != c.expected_status)
      fail($sformatf("%s, test expects %s", where, status_name(c.expected_status)));
    else pass();

    // Remaining fields
    refused = predicted == StatusBadOpcode || predicted == StatusBadLength;
    check(item.opcode == c.opcode && item.tag == c.tag, $sformatf(
          "%s, opcode or tag differs from the command", where));
    check(item.raw[31:20] == 0 && item.raw[63:55] == 0, $sformatf("%s, reserved bits set", where));
    if (refused || c.opcode == OpNop)
      check(item.cycles == 0, $sformatf("%s, execution cycles must be 0", where));
    else check(item.cycles != 0, $sformatf("%s, execution cycles are 0", where));
    check(!item.stash || (c.opcode == OpAclInsert && status == StatusOk), $sformatf(
          "%s, stash bit set", where));
    check(
        item.moves == 0 || ((c.opcode == OpAclInsert || c.opcode == OpHostInsert) &&
                              status == StatusOk),
        $sformatf("%s, cuckoo moves on a command that makes none", where));

    // Follow the model, which stays the reference on a mismatch
    model.apply(c, (status == predicted || capacity) ? status : predicted);

    // Register expectations
    cmd_count++;
    if (status != StatusOk) begin
      cmd_errors++;
      irq_expected[IrqError] = 1'b1;
    end
    moves_total += int'(item.moves);
    if (int'(item.moves) > moves_max) moves_max = int'(item.moves);
    if (item.stash && rules_at_first_spill < 0) rules_at_first_spill = model.acl_rules - 1;
    if (item.stash) begin
      stash_used++;
      irq_expected[IrqStash] = 1'b1;
    end
    if (c.opcode == OpAclDelete && status == StatusOk) stash_exact = 1'b0;
    if (int'(item.cycles) > update_max) update_max = int'(item.cycles);

    // Route update time
    if (c.is_route() && c.index <= last_beat.size() && c.index <= presented.size()) begin
      longint start = last_beat[c.index-1];
      int elapsed;
      if (c.index > 1 && presented[c.index-2] > start) start = presented[c.index-2];
      elapsed = int'(presented[c.index-1] - start);
      route_updates++;
      route_update_sum += elapsed;
      if (elapsed > route_update_max) route_update_max = elapsed;
    end

    check_ready();
    prune();
  endfunction

  // Key and result events
  function void key_accepted(key_item k, longint cycle);
    key_record record;
    record.key = k;
    record.accepted = cycle;

    // Count completions presented before this cycle, from the newest back
    record.lower = presented.size();
    while (record.lower > 0 && presented[record.lower-1] >= cycle) record.lower--;
    pending.push_back(record);
    accepted_keys++;
    lookups_since_clear++;
  endfunction

  function void result_seen(result_item r, longint cycle);
    result_record record;
    int latency;
    if (pending.size() == 0) begin
      fail($sformatf("result with no key outstanding: %s", result_string(r)));
      return;
    end
    record.key = pending[0].key;
    record.accepted = pending[0].accepted;
    record.seen = cycle;
    record.result = r;
    record.lower = pending[0].lower;
    record.upper = received;
    void'(pending.pop_front());
    latency = int'(cycle - record.accepted);
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    check(latency == LookupLatency, $sformatf(
          "latency %0d for key %s accepted in cycle %0d",
          latency,
          key_string(
              record.key
          ),
          record.accepted
          ));
    unchecked.push_back(record);
    check_ready();
  endfunction

  // Report keys whose result is overdue
  function void tick(longint cycle);
    while (pending.size() > 0 && pending[0].accepted + LookupLatency < cycle) begin
      fail($sformatf(
           "no result for key %s accepted in cycle %0d",
           key_string(
               pending[0].key
           ),
           pending[0].accepted
           ));
      void'(pending.pop_front());
    end
  endfunction

  // Check every result whose newest possible state the model already holds
  function void check_ready();
    while (unchecked.size() > 0 && unchecked[0].upper <= model.version) begin
      check_result(unchecked[0]);
      void'(unchecked.pop_front());
    end
  endfunction

  // Before-or-after rule with a floor: the earliest matching state at or above both the floor and
  // the last completion before the key, up to the last command received
  function void check_result(result_record record);
    int start = (floor > record.lower) ? floor : record.lower;
    bit [7:0] actions[$];
    result_item expected;
    result_item first;
    int reverted = -1;
    results_checked++;
    if (record.result.route_hit) route_hits++;
    if (record.result.host_hit) host_hits++;
    if (record.result.acl_hit) acl_hits++;
    for (int at = start; at <= record.upper; at++) begin
      if (at > start && !model.changed[at]) continue;
      expected = model.lookup(record.key, at, actions);
      if (at == start) first = expected;
      if (result_matches(record.result, expected, actions)) begin
        note_watched(record, at);
        if (at > floor) begin
          floor = at;
          floor_accepted = record.accepted;
          floor_tag = record.key.tag;
        end
        pass();
        prune();
        return;
      end
    end

    // Look for an older state that the result shows, while the history still holds it
    for (int at = start - 1; at >= pruned_at && reverted < 0; at--) begin
      bit [7:0] older_actions[$];
      if (result_matches(record.result, model.lookup(record.key, at, older_actions), older_actions))
        reverted = at;
    end
    if (reverted >= record.lower) below_floor++;
    else if (reverted >= 0) below_completion++;
    fail($sformatf(
         "result differs: key %s accepted in cycle %0d, states %0d to %0d, floor %0d\n  expected %s\n  seen     %s",
         key_string(
             record.key
         ),
         record.accepted,
         record.lower,
         record.upper,
         floor,
         result_string(
             first
         ),
         result_string(
             record.result
         )
         ));
    // Print the detail only with the error line it belongs to
    if (shown <= show_limit) begin
      if (record.upper > start)
        $display("  expected at state %0d: %s", record.upper, result_string(expected));
      if (reverted >= record.lower)
        $display(
            "  matches state %0d, below the floor %0d set by the result of tag %02h accepted in cycle %0d",
            reverted,
            floor,
            floor_tag,
            floor_accepted
        );
      else if (reverted >= 0)
        $display("  matches state %0d, older than the last completion before the key", reverted);
    end
  endfunction

  // Oldest state a result in flight or to come can be checked against
  function int oldest_needed();
    int oldest = presented.size();
    if (pending.size() > 0 && pending[0].lower < oldest) oldest = pending[0].lower;
    if (unchecked.size() > 0 && unchecked[0].lower < oldest) oldest = unchecked[0].lower;
    return (floor > oldest) ? floor : oldest;
  endfunction

  // Drop model entries that died below the states still needed, a few states at a time
  function void prune();
    int oldest = oldest_needed() - KeptBelowFloor;
    if (oldest > history_from) oldest = history_from;
    if (oldest - pruned_at < PruneStep) return;
    model.prune(oldest);
    pruned_at = oldest;
  endfunction

  static function bit result_matches(result_item seen, result_item expected, bit [7:0] actions[$]);
    bit action_ok = seen.action == expected.action;
    foreach (actions[i]) if (seen.action == actions[i]) action_ok = 1'b1;
    return seen.tag == expected.tag && seen.route_hit == expected.route_hit &&
        seen.host_hit == expected.host_hit && seen.next_hop == expected.next_hop &&
        seen.acl_hit == expected.acl_hit && action_ok && seen.rule_id == expected.rule_id;
  endfunction

  // Final summary
  function void report();
    if (unchecked.size() > 0 || pending.size() > 0)
      fail($sformatf(
           "%0d results unchecked and %0d keys without a result at the end",
           unchecked.size(),
           pending.size()
           ));
    if (completed != commands.size()) begin
      fail($sformatf(
           "%0d of %0d commands completed at the end, %0d received",
           completed,
           commands.size(),
           received
           ));
      $display("  oldest outstanding: %s", commands[completed].describe());
    end
    $display("Lookups: %0d keys accepted, %0d results checked, %0d dropped by reset",
             accepted_keys, results_checked, dropped_at_reset);
    if (results_checked > 0) begin
      $display("Results: %0d route hits, %0d host hits, %0d ACL hits", route_hits, host_hits,
               acl_hits);
      $display("Latency: min %0d, max %0d cycles", latency_min, latency_max);
      $display(
          "Order: floor at state %0d, %0d older than the last completion, %0d results below it",
          floor, below_completion, below_floor);
    end
    if (commands.size() > 0 || completed > 0) begin
      string text = "";
      for (int i = 0; i < 16; i++)
      if (status_counts[i] > 0)
        text = {text, $sformatf(" %s %0d", status_name(i), status_counts[i])};
      $display("Completions:%s", text);
    end
    if (route_updates > 0)
      $display(
          "Route update time: %0d commands, mean %0d, max %0d cycles",
          route_updates,
          int'(route_update_sum / route_updates),
          route_update_max
      );
    $display("Checks: %0d passed, %0d failed", passed, failed);
  endfunction
endclass

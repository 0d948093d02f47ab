// Update path test base

// Route or host route aimed at by a back-to-back command run, with what the test expects of it
typedef struct {
  int         vrf;
  bit         v6;
  bit [127:0] addr;
  int         length;
  bit         present;
  int         next_hop;
  int         covering_hop;
  string      what;
} update_target;

class fhd_update_base extends fhd_order_base;
  longint watchdog_cycles = 1_500_000;
  int hop = 'h7_0000;
  int pulses_taken;
  int batch_first;

  function new(string name);
    super.new(name);
  endfunction

  // Stop the run with a failure once it has taken too many cycles
  task start_watchdog();
    longint limit;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    limit = env.sys.cycle + watchdog_cycles;
    fork
      begin
        wait (env.sys.cycle >= limit);
        env.scoreboard.fail($sformatf("%s: watchdog, no end after %0d cycles", name, watchdog_cycles
                            ));
        env.report();
        $finish;
      end
    join_none
  endtask

  function int take_hop();
    hop++;
    return hop;
  endfunction

  // Newest completion with a tag and opcode
  function bit [63:0] completion_of(bit [7:0] tag, bit [7:0] opcode);
    for (int i = completions.size() - 1; i >= 0; i--)
    if (completions[i][15:8] == tag && completions[i][7:0] == opcode) return completions[i];
    return '0;
  endfunction

  // Change m_cpl_tready between clock edges, so that the completion driver takes the new
  // setting at exactly the next edge
  task set_completions(int percent);
    @(negedge env.sys.clk);
    env.set_cpl_backpressure(percent);
  endtask

  // Wait until every queued packet is taken or the command stream has stalled for a while
  task wait_stalled(int stall_cycles = 300, int limit = 100000);
    int run_length = 0;
    for (int cycle = 0; cycle < limit; cycle++) begin
      @(posedge env.sys.clk);
      if (env.cmd.tvalid && !env.cmd.tready) run_length++;
      else run_length = 0;
      if (run_length >= stall_cycles || !env.cmd_driver.busy()) break;
    end
  endtask

  // With m_cpl_tready held low, raise it for one cycle every gap cycles until every command has
  // completed. Each pulse must take exactly the completion presented before it.
  task drain_by_pulses(int gap, int limit = 2000);
    int pulses = 0;
    pulses_taken = 0;
    while (env.scoreboard.completed < env.scoreboard.commands.size() && pulses < limit) begin
      int taken_before;
      bit presented;
      env.cycles(gap);
      @(negedge env.sys.clk);
      env.set_cpl_backpressure(0);
      @(negedge env.sys.clk);
      env.set_cpl_backpressure(100);
      taken_before = env.scoreboard.completed;
      presented = env.cpl.tvalid;
      @(negedge env.sys.clk);
      check(env.scoreboard.completed - taken_before == int'(presented), $sformatf(
            "one-cycle m_cpl_tready pulse with m_cpl_tvalid %0b took %0d completions",
            presented,
            env.scoreboard.completed - taken_before
            ));
      pulses++;
      if (presented) pulses_taken++;
    end
    check(env.scoreboard.completed == env.scoreboard.commands.size(), $sformatf(
          "%0d of %0d commands completed after %0d one-cycle pulses",
          env.scoreboard.completed,
          env.scoreboard.commands.size(),
          pulses
          ));
  endtask

  // Run a batch of queued commands with completions held back: hold m_cpl_tready low, queue the
  // batch, let the command stream stall, then take the completions one pulse at a time
  task held_batch_start();
    set_completions(100);
    batch_first = env.scoreboard.commands.size();
  endtask

  task held_batch_end(int gap);
    int received;
    wait_stalled();
    received = env.scoreboard.received - batch_first;
    check(env.scoreboard.completed < env.scoreboard.commands.size(),
          "every command completed with m_cpl_tready held low");
    drain_by_pulses(gap);
    progress($sformatf(
             "%0d of %0d packets taken before the stream stalled, %0d completions taken by one-cycle pulses",
             received,
             env.scoreboard.commands.size() - batch_first,
             pulses_taken
             ));
    set_completions(0);
  endtask

  // Keys at both ends of a prefix, inside it and just outside it
  function void prefix_keys(update_target t, ref key_item keys[$]);
    bit [127:0] first = first_addr(t.v6, t.addr, t.length);
    bit [127:0] last = last_addr(t.v6, t.addr, t.length);
    bit [127:0] addrs[$];
    addrs = '{first, last, with_junk(t.v6, t.addr, t.length), first - 1, last + 1};
    foreach (addrs[i]) keys.push_back(t.v6 ? v6_key(t.vrf, addrs[i]) : v4_key(t.vrf, addrs[i][31:0]));
  endfunction

  // Route result of a key inside a target, as the specification gives it
  task expect_target(update_target t);
    key_item k;
    bit [127:0] inner = (t.length == 0) ? t.addr : with_junk(t.v6, t.addr, t.length);
    k = t.v6 ? v6_key(t.vrf, inner) : v4_key(t.vrf, inner[31:0]);
    if (t.present) expect_route(k, 1'b1, 1'b0, t.next_hop);
    else expect_route(k, t.covering_hop >= 0, 1'b0, (t.covering_hop >= 0) ? t.covering_hop : 0);
  endtask

  // Flood the key port with a list of keys
  task flood(key_item keys[$]);
    int probes[$];
    foreach (keys[i]) probes.push_back(0);
    start_flood(keys, probes);
  endtask

  // Stop the flood, settle and compare counters, leaving the flood to be started again
  task quiet_point(string text);
    stop_flood();
    settle();
    env.check_counters();
    progress($sformatf("%s, commands done and counters compared", text));
  endtask
endclass

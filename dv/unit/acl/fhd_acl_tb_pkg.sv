// ACL unit testbench classes

package fhd_acl_tb_pkg;
  import fhd_pkg::*;

  localparam logic [PHASE_W-1:0] PROBE_UPDATE_PHASE = update_phase(OFS_PROBE);
  localparam int unsigned VERDICT_DELAY = OFS_MERGE - OFS_PROBE;
  localparam int unsigned RESET_CYCLES = 6;
  localparam int unsigned ACK_LIMIT = SLOT_PERIOD;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam longint unsigned CYCLE_LIMIT = 400_000;

  typedef enum {
    KERNEL_RESET,
    KERNEL_SWEEP,
    KERNEL_RUN
  } kernel_state_e;

  typedef enum {
    WHERE_BANK,
    WHERE_STASH
  } where_e;

  // Seeded xorshift generator, so every run sees the same stimulus
  class acl_tb_random;
    local bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 1;
    endfunction

    function bit [31:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return 32'((state * 64'h2545_f491_4f6c_dd1d) >> 32);
    endfunction

    function int unsigned below(int unsigned limit);
      return next() % limit;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function logic [127:0] wide();
      return {next(), next(), next(), next()};
    endfunction
  endclass

  // Tuple masks and range checkers as the key stage holds them
  class acl_tb_config;
    tuple_cfg_t tuples[ACL_TUPLES];
    range_cfg_t ranges[RANGES];

    function void clear();
      foreach (tuples[tuple]) tuples[tuple] = '0;
      foreach (ranges[index]) ranges[index] = '0;
    endfunction

    function bit claimed(int unsigned tuple);
      if (tuple % 2 == 0) return 1'b0;
      return tuples[tuple-1].valid && (tuples[tuple-1].family == FAMILY_V6);
    endfunction

    function bit active(int unsigned tuple, family_e family);
      return tuples[tuple].valid && (tuples[tuple].family == family) && !claimed(tuple);
    endfunction

    function bit range_hit(int unsigned index, acl_key_t key);
      logic [PORT_W-1:0] port;
      port = (ranges[index].field == RANGE_SPORT) ? key.sport : key.dport;
      return (port >= ranges[index].low) && (port <= ranges[index].high);
    endfunction
  endclass

  // One stored rule and where the testbench placed it
  class acl_tb_rule;
    int unsigned tuple;
    family_e     family;
    acl_rule_t   rule;
    where_e      where;
    int unsigned way;
    int unsigned row;
    int unsigned slot;
    int unsigned stash_index;
  endclass

  // Reference model, a linear priority scan over the stored rules
  class acl_tb_model;
    acl_tb_rule rules[$];

    function void clear();
      rules.delete();
    endfunction

    function void add(acl_tb_rule rule);
      rules.push_back(rule);
    endfunction

    function void remove(acl_tb_rule rule);
      foreach (rules[index]) begin
        if (rules[index] == rule) begin
          rules.delete(index);
          return;
        end
      end
    endfunction

    function bit key_matches(acl_tb_config cfg, acl_tb_rule stored, acl_key_t key);
      acl_key_t mask;
      acl_key_t want;
      mask = cfg.tuples[stored.tuple].mask;
      want = stored.rule.key;
      if ((key.vrf & mask.vrf) != want.vrf) return 1'b0;
      if ((key.src & mask.src) != want.src) return 1'b0;
      if ((key.dst & mask.dst) != want.dst) return 1'b0;
      if ((key.proto & mask.proto) != want.proto) return 1'b0;
      if ((key.sport & mask.sport) != want.sport) return 1'b0;
      if ((key.dport & mask.dport) != want.dport) return 1'b0;
      if ((key.dscp & mask.dscp) != want.dscp) return 1'b0;
      return 1'b1;
    endfunction

    function void lookup(acl_tb_config cfg, acl_key_t key, family_e family, output bit hit,
                         output logic [RULE_ID_W-1:0] rule_id, output logic [ACTION_W-1:0] action);
      acl_tb_rule best;
      best = null;
      foreach (rules[index]) begin
        acl_tb_rule stored;
        stored = rules[index];
        if (!cfg.active(stored.tuple, family)) continue;
        if (!key_matches(cfg, stored, key)) continue;
        if (stored.rule.range0.valid && !cfg.range_hit(stored.rule.range0.index, key)) continue;
        if (stored.rule.range1.valid && !cfg.range_hit(stored.rule.range1.index, key)) continue;
        if (best == null) begin
          best = stored;
        end else if (stored.rule.prio > best.rule.prio) begin
          best = stored;
        end else if (stored.rule.prio == best.rule.prio && stored.rule.rule_id < best.rule.rule_id) begin
          best = stored;
        end
      end
      hit = (best != null);
      rule_id = hit ? best.rule.rule_id : '0;
      action = hit ? best.rule.action : '0;
    endfunction
  endclass

  // One lookup with its expected verdict
  class acl_tb_probe;
    acl_key_t                                          key;
    family_e                                           family;
    logic            [ACL_TUPLES-1:0]                  active;
    logic            [    RANGES-1:0]                  range_hit;
    logic            [ ACL_BANKS-1:0][ACL_INDEX_W-1:0] bucket;
    bit                                                hit;
    logic            [ RULE_ID_W-1:0]                  rule_id;
    logic            [  ACTION_W-1:0]                  action;
    longint unsigned                                   issue_cycle;
  endclass

  // Drivers, shadow tables and scoreboard around the unit
  class acl_tb_env;
    virtual fhd_acl_tb_if vif;
    acl_tb_random random;
    acl_tb_config cfg;
    acl_tb_model model;

    acl_row_t shadow[ACL_BANKS][ACL_ROWS];
    bit stash_used[STASH_ENTRIES];

    acl_tb_probe pending[$];
    acl_tb_probe in_flight[$];

    kernel_state_e state;
    kernel_state_e sampled_state;
    int unsigned reset_left;
    int unsigned sweep_row;
    logic [PHASE_W-1:0] phase;
    longint unsigned cycle;
    longint unsigned sweep_end_cycle;
    longint unsigned stash_ack_cycle;

    logic [ACL_BANKS-1:0][ACL_INDEX_W-1:0] bank_addr;
    acl_row_t [ACL_BANKS-1:0] bank_wdata;

    int unsigned passed;
    int unsigned failed;
    int unsigned verdicts;
    int unsigned verdict_hits;

    function new(virtual fhd_acl_tb_if vif, bit [63:0] seed);
      this.vif = vif;
      random = new(seed);
      cfg = new();
      model = new();
      cfg.clear();
      state = KERNEL_RESET;
      sampled_state = KERNEL_RESET;
      reset_left = RESET_CYCLES;
      cycle = 0;
      bank_addr = '0;
      bank_wdata = '0;
      clear_shadow();
    endfunction

    function void clear_shadow();
      foreach (shadow[bank, row]) shadow[bank][row] = '0;
      foreach (stash_used[index]) stash_used[index] = 1'b0;
    endfunction

    function void check(bit condition, string what);
      if (condition) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL cycle %0d: %s", cycle, what);
        if (failed >= ERROR_LIMIT) stop($sformatf("%0d failures", failed));
      end
    endfunction

    // End the run with its summary, failing
    function void stop(string why);
      $display("stopped at cycle %0d: %s", cycle, why);
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "acl unit: %s", why);
    endfunction

    // Clock kernel: slot phase, reset, sweep, probe issue and verdict check. The cycle
    // watchdog ends a run that hangs.
    task run_kernel();
      forever begin
        @(vif.cb);
        cycle++;
        monitor();
        drive_cycle();
        if (cycle > CYCLE_LIMIT) begin
          failed++;
          stop($sformatf("cycle watchdog, no end after %0d cycles", CYCLE_LIMIT));
        end
      end
    endtask

    task drive_cycle();
      sampled_state = state;
      vif.cb.probe_valid <= 1'b0;
      case (state)
        KERNEL_RESET: begin
          vif.cb.rst_n <= 1'b0;
          vif.cb.phase <= '0;
          vif.cb.sweep <= 1'b0;
          vif.cb.sweep_row <= '0;
          reset_left--;
          if (reset_left == 0) begin
            state = KERNEL_SWEEP;
            sweep_row = 0;
            phase = '0;
          end
        end
        KERNEL_SWEEP: begin
          vif.cb.rst_n <= 1'b1;
          vif.cb.phase <= phase;
          vif.cb.sweep <= 1'b1;
          vif.cb.sweep_row <= SWEEP_ROW_W'(sweep_row);
          advance_phase();
          if (sweep_row == SWEEP_ROWS - 1) begin
            state = KERNEL_RUN;
            sweep_end_cycle = cycle;
          end else begin
            sweep_row++;
          end
        end
        default: begin
          vif.cb.rst_n <= 1'b1;
          vif.cb.phase <= phase;
          vif.cb.sweep <= 1'b0;
          if (phase != PROBE_UPDATE_PHASE && pending.size() > 0) begin
            issue(pending.pop_front());
          end
          advance_phase();
        end
      endcase
    endtask

    function void advance_phase();
      phase = (phase == PHASE_W'(SLOT_PERIOD - 1)) ? '0 : phase + 1'b1;
    endfunction

    task issue(acl_tb_probe probe);
      probe.issue_cycle = cycle;
      vif.cb.probe_valid <= 1'b1;
      vif.cb.probe_key <= probe.key;
      vif.cb.tuple_active <= probe.active;
      vif.cb.range_hit <= probe.range_hit;
      vif.cb.bucket <= probe.bucket;
      in_flight.push_back(probe);
    endtask

    // Compare the verdict of the cycle just ended
    function void monitor();
      acl_tb_probe probe;
      if (sampled_state == KERNEL_RESET) return;
      if (in_flight.size() > 0 && in_flight[0].issue_cycle + VERDICT_DELAY < cycle - 1) begin
        probe = in_flight.pop_front();
        check(1'b0, $sformatf("no verdict for the probe of cycle %0d", probe.issue_cycle));
      end
      if (!vif.cb.verdict_valid) return;
      if (in_flight.size() == 0) begin
        check(1'b0, "verdict without a probe");
        return;
      end
      probe = in_flight.pop_front();
      verdicts++;
      if (probe.hit) verdict_hits++;
      check(probe.issue_cycle + VERDICT_DELAY == cycle - 1, $sformatf(
            "verdict of the probe of cycle %0d arrived in cycle %0d", probe.issue_cycle, cycle - 1
            ));
      check(
          vif.cb.verdict_hit == probe.hit && vif.cb.verdict_rule_id == probe.rule_id
            && vif.cb.verdict_action == probe.action,
          $sformatf(
          "probe of cycle %0d: got hit %0d rule %0d action %0d, expected hit %0d rule %0d action %0d",
          probe.issue_cycle,
          vif.cb.verdict_hit,
          vif.cb.verdict_rule_id,
          vif.cb.verdict_action,
          probe.hit,
          probe.rule_id,
          probe.action
          ));
    endfunction

    // Reset the unit, dropping lookups in flight, and wait for the sweep to end
    function void start_reset();
      pending.delete();
      in_flight.delete();
      model.clear();
      clear_shadow();
      reset_left = RESET_CYCLES;
      state = KERNEL_RESET;
    endfunction

    task reset();
      start_reset();
      wait_sweep();
    endtask

    task wait_sweep();
      while (state != KERNEL_RUN) @(vif.cb);
    endtask

    task wait_cycles(int unsigned count);
      repeat (count) @(vif.cb);
    endtask

    task drain();
      while (pending.size() > 0 || in_flight.size() > 0) @(vif.cb);
    endtask

    task apply_config();
      tuple_cfg_t [ACL_TUPLES-1:0] tuples;
      range_cfg_t [RANGES-1:0] ranges;
      foreach (cfg.tuples[tuple]) tuples[tuple] = cfg.tuples[tuple];
      foreach (cfg.ranges[index]) ranges[index] = cfg.ranges[index];
      vif.cb.tuples <= tuples;
      vif.cb.ranges <= ranges;
      @(vif.cb);
    endtask

    // Hash a masked key to a row; any function works, because the probe carries the rows
    function int unsigned bucket_of(int unsigned tuple, int unsigned way, acl_key_t key);
      logic [ACL_KEY_W-1:0] bits;
      int unsigned hash;
      bits = key;
      hash = 32'h811c_9dc5 ^ (tuple * 131 + way * 7919);
      for (int unsigned index = 0; index < ACL_KEY_W; index += 8) begin
        hash = (hash ^ 32'(bits[index+:8])) * 32'h0100_0193;
      end
      return hash % ACL_ROWS;
    endfunction

    function int unsigned bank_of(int unsigned tuple, int unsigned way);
      return tuple * ACL_WAYS + way;
    endfunction

    // Build a probe and its expected verdict
    function acl_tb_probe make_probe(acl_key_t key, family_e family);
      acl_tb_probe probe;
      probe = new();
      probe.key = key;
      probe.family = family;
      for (int unsigned tuple = 0; tuple < ACL_TUPLES; tuple++) begin
        probe.active[tuple] = cfg.active(tuple, family);
      end
      for (int unsigned index = 0; index < RANGES; index++) begin
        probe.range_hit[index] = cfg.range_hit(index, key);
      end
      for (int unsigned bank = 0; bank < ACL_BANKS; bank++) begin
        int unsigned tuple;
        int unsigned way;
        tuple = bank / ACL_WAYS;
        way   = bank % ACL_WAYS;
        if (cfg.active(tuple, family)) begin
          probe.bucket[bank] = ACL_INDEX_W'(bucket_of(tuple, way, key & cfg.tuples[tuple].mask));
        end else if (cfg.claimed(tuple) && cfg.active(tuple - 1, family)) begin
          probe.bucket[bank] =
              ACL_INDEX_W'(bucket_of(tuple - 1, way, key & cfg.tuples[tuple-1].mask));
        end else begin
          probe.bucket[bank] = ACL_INDEX_W'(random.below(ACL_ROWS));
        end
      end
      model.lookup(cfg, key, family, probe.hit, probe.rule_id, probe.action);
      return probe;
    endfunction

    function void probe(acl_key_t key, family_e family);
      pending.push_back(make_probe(key, family));
    endfunction

    // Probe and also check the model against a hand-worked verdict
    function void probe_expect(acl_key_t key, family_e family, bit hit,
                               logic [RULE_ID_W-1:0] rule_id, string what);
      acl_tb_probe probe;
      probe = make_probe(key, family);
      check(probe.hit == hit && (!hit || probe.rule_id == rule_id), $sformatf(
            "%s: model gives hit %0d rule %0d, expected hit %0d rule %0d",
            what,
            probe.hit,
            probe.rule_id,
            hit,
            rule_id
            ));
      pending.push_back(probe);
    endfunction

    // Write one row, or the same row of an IPv6 pair in one update cycle
    task write_row(int unsigned bank, int unsigned row, acl_row_t data);
      bank_addr[bank]   = ACL_INDEX_W'(row);
      bank_wdata[bank]  = data;
      shadow[bank][row] = data;
      write_request(ACL_BANKS'(1) << bank);
    endtask

    task write_row_pair(int unsigned low_bank, int unsigned row, acl_row_t low_data,
                        acl_row_t high_data);
      bank_addr[low_bank] = ACL_INDEX_W'(row);
      bank_wdata[low_bank] = low_data;
      shadow[low_bank][row] = low_data;
      bank_addr[low_bank+ACL_WAYS] = ACL_INDEX_W'(row);
      bank_wdata[low_bank+ACL_WAYS] = high_data;
      shadow[low_bank+ACL_WAYS][row] = high_data;
      write_request((ACL_BANKS'(1) << low_bank) | (ACL_BANKS'(1) << (low_bank + ACL_WAYS)));
    endtask

    task write_request(logic [ACL_BANKS-1:0] request);
      logic [ACL_BANKS-1:0] granted;
      int unsigned waited;
      vif.cb.bank_addr <= bank_addr;
      vif.cb.bank_wdata <= bank_wdata;
      vif.cb.bank_we <= request;
      vif.cb.bank_req <= request;
      waited = 0;
      forever begin
        @(vif.cb);
        waited++;
        granted = vif.cb.bank_ack & request;
        if (granted == request) break;
        if (granted != '0) begin
          check(1'b0, "bank writes of one update cycle acked apart");
          break;
        end
        if (waited > ACK_LIMIT) begin
          check(1'b0, "bank write not acked within a slot period");
          break;
        end
      end
      vif.cb.bank_req <= '0;
    endtask

    task write_stash(int unsigned index, stash_entry_t entry, int unsigned limit = ACK_LIMIT);
      int unsigned waited;
      vif.cb.stash_index <= STASH_INDEX_W'(index);
      vif.cb.stash_entry <= entry;
      vif.cb.stash_req   <= 1'b1;
      waited = 0;
      forever begin
        @(vif.cb);
        waited++;
        if (vif.cb.stash_ack) break;
        if (waited > limit) begin
          check(1'b0, "stash write not acked in time");
          break;
        end
      end
      stash_ack_cycle = cycle - 1;
      vif.cb.stash_req <= 1'b0;
    endtask

    // Slot placement
    function bit slot_free(acl_tb_rule rule, int unsigned way, int unsigned row, int unsigned slot);
      int unsigned low_bank;
      low_bank = bank_of(rule.tuple, way);
      if (rule.family == FAMILY_V4) return !shadow[low_bank][row][slot].valid;
      return !shadow[low_bank][row][slot].valid && !shadow[low_bank+ACL_WAYS][row][slot].valid;
    endfunction

    function bit find_slot(acl_tb_rule rule, output int unsigned way, output int unsigned row,
                           output int unsigned slot);
      int unsigned first_way;
      first_way = random.below(ACL_WAYS);
      for (int unsigned attempt = 0; attempt < ACL_WAYS; attempt++) begin
        way = (first_way + attempt) % ACL_WAYS;
        row = bucket_of(rule.tuple, way, rule.rule.key);
        for (slot = 0; slot < ACL_SLOTS; slot++) begin
          if (slot_free(rule, way, row, slot)) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function bit find_stash(output int unsigned index);
      int unsigned first;
      first = random.below(STASH_ENTRIES);
      for (int unsigned attempt = 0; attempt < STASH_ENTRIES; attempt++) begin
        index = (first + attempt) % STASH_ENTRIES;
        if (!stash_used[index]) return 1'b1;
      end
      return 1'b0;
    endfunction

    function stash_entry_t stash_entry_of(acl_tb_rule rule, bit valid);
      stash_entry_t entry;
      entry.valid = valid;
      entry.tuple = TUPLE_W'(rule.tuple);
      for (int unsigned way = 0; way < ACL_WAYS; way++) begin
        entry.bucket[way] = ACL_INDEX_W'(bucket_of(rule.tuple, way, rule.rule.key));
      end
      entry.mask = cfg.tuples[rule.tuple].mask;
      entry.rule = rule.rule;
      return entry;
    endfunction

    // Write a rule into a bank slot, or clear that slot's valid bits
    task write_slot(acl_tb_rule rule, int unsigned way, int unsigned row, int unsigned slot,
                    bit valid);
      int unsigned low_bank;
      acl_row_t low_row;
      acl_row_t high_row;
      low_bank = bank_of(rule.tuple, way);
      low_row  = shadow[low_bank][row];
      if (rule.family == FAMILY_V4) begin
        if (valid) low_row[slot].payload = pack_v4_rule(rule.rule);
        low_row[slot].valid = valid;
        write_row(low_bank, row, low_row);
      end else begin
        high_row = shadow[low_bank+ACL_WAYS][row];
        if (valid) begin
          low_row[slot].payload  = rule.rule[ACL_PAYLOAD_W-1:0];
          high_row[slot].payload = rule.rule[ACL_RULE_W-1:ACL_PAYLOAD_W];
        end
        low_row[slot].valid  = valid;
        high_row[slot].valid = valid;
        write_row_pair(low_bank, row, low_row, high_row);
      end
    endtask

    // Store a rule in its buckets, or in the stash when they are full or when asked
    task insert(acl_tb_rule rule, bit to_stash, output bit stored);
      int unsigned way;
      int unsigned row;
      int unsigned slot;
      int unsigned index;
      stored = 1'b0;
      if (!to_stash && find_slot(rule, way, row, slot)) begin
        rule.where = WHERE_BANK;
        rule.way   = way;
        rule.row   = row;
        rule.slot  = slot;
        write_slot(rule, way, row, slot, 1'b1);
        stored = 1'b1;
      end else if (find_stash(index)) begin
        rule.where = WHERE_STASH;
        rule.stash_index = index;
        stash_used[index] = 1'b1;
        write_stash(index, stash_entry_of(rule, 1'b1));
        stored = 1'b1;
      end
      if (stored) model.add(rule);
    endtask

    task remove(acl_tb_rule rule);
      if (rule.where == WHERE_BANK) begin
        write_slot(rule, rule.way, rule.row, rule.slot, 1'b0);
      end else begin
        stash_used[rule.stash_index] = 1'b0;
        write_stash(rule.stash_index, stash_entry_of(rule, 1'b0));
      end
      model.remove(rule);
    endtask

    // Move a rule between its slot and the stash, new place first or both in one update cycle
    task move_to_stash(acl_tb_rule rule, bit same_cycle);
      int unsigned index;
      if (rule.where != WHERE_BANK || !find_stash(index)) return;
      stash_used[index] = 1'b1;
      if (same_cycle) begin
        fork
          write_stash(index, stash_entry_of(rule, 1'b1));
          write_slot(rule, rule.way, rule.row, rule.slot, 1'b0);
        join
      end else begin
        write_stash(index, stash_entry_of(rule, 1'b1));
        write_slot(rule, rule.way, rule.row, rule.slot, 1'b0);
      end
      rule.where = WHERE_STASH;
      rule.stash_index = index;
    endtask

    task move_to_bank(acl_tb_rule rule, bit same_cycle);
      int unsigned way;
      int unsigned row;
      int unsigned slot;
      if (rule.where != WHERE_STASH || !find_slot(rule, way, row, slot)) return;
      if (same_cycle) begin
        fork
          write_slot(rule, way, row, slot, 1'b1);
          write_stash(rule.stash_index, stash_entry_of(rule, 1'b0));
        join
      end else begin
        write_slot(rule, way, row, slot, 1'b1);
        write_stash(rule.stash_index, stash_entry_of(rule, 1'b0));
      end
      stash_used[rule.stash_index] = 1'b0;
      rule.where = WHERE_BANK;
      rule.way = way;
      rule.row = row;
      rule.slot = slot;
    endtask

    // Move a rule to a slot in its other way, copy first
    task move_way(acl_tb_rule rule);
      int unsigned way;
      int unsigned row;
      int unsigned slot;
      bit found;
      if (rule.where != WHERE_BANK) return;
      way   = 1 - rule.way;
      row   = bucket_of(rule.tuple, way, rule.rule.key);
      found = 1'b0;
      for (slot = 0; slot < ACL_SLOTS; slot++) begin
        if (slot_free(rule, way, row, slot)) begin
          found = 1'b1;
          break;
        end
      end
      if (!found) return;
      write_slot(rule, way, row, slot, 1'b1);
      write_slot(rule, rule.way, rule.row, rule.slot, 1'b0);
      rule.way  = way;
      rule.row  = row;
      rule.slot = slot;
    endtask
  endclass

  // Directed and random tests
  class acl_tb_test;
    acl_tb_env env;
    acl_tb_random random;
    int unsigned next_rule;
    acl_tb_rule moving[$];
    acl_tb_rule current;
    bit feeding;

    function new(virtual fhd_acl_tb_if vif);
      env = new(vif, 64'h0ac1_5eed);
      random = env.random;
      next_rule = 0;
    endfunction

    // Unique rule IDs in a scattered order
    function logic [RULE_ID_W-1:0] new_rule_id();
      next_rule++;
      return RULE_ID_W'(next_rule * 7919 + 1021);
    endfunction

    function acl_key_t random_key(family_e family);
      acl_key_t key;
      key.vrf = random.chance(70) ? VRF_W'(random.below(4)) : VRF_W'(random.next());
      key.src = random.wide();
      key.dst = random.wide();
      if (family == FAMILY_V4) begin
        key.src[ADDR_W-1:V4_ADDR_W] = '0;
        key.dst[ADDR_W-1:V4_ADDR_W] = '0;
      end
      case (random.below(
          4
      ))
        0: key.proto = 8'd6;
        1: key.proto = 8'd17;
        2: key.proto = 8'd1;
        default: key.proto = PROTO_W'(random.next());
      endcase
      key.sport = PORT_W'(random.next());
      key.dport = PORT_W'(random.next());
      key.dscp  = DSCP_W'(random.next());
      return key;
    endfunction

    function logic [ADDR_W-1:0] prefix_mask(int unsigned length, int unsigned width);
      logic [ADDR_W-1:0] mask;
      mask = '0;
      for (int unsigned bit_index = 0; bit_index < length; bit_index++) begin
        mask[width-1-bit_index] = 1'b1;
      end
      return mask;
    endfunction

    // IPv4 masks carry random upper address bits, which must not matter
    function acl_key_t random_mask(family_e family);
      acl_key_t mask;
      int unsigned width;
      width = (family == FAMILY_V4) ? V4_ADDR_W : ADDR_W;
      mask.vrf = random.chance(80) ? '1 : '0;
      mask.src = prefix_mask(random.below(width + 1), width);
      mask.dst = prefix_mask(random.below(width + 1), width);
      if (family == FAMILY_V4) begin
        mask.src[ADDR_W-1:V4_ADDR_W] = random.wide();
        mask.dst[ADDR_W-1:V4_ADDR_W] = random.wide();
      end
      mask.proto = random.chance(60) ? '1 : '0;
      mask.sport = random.chance(30) ? PORT_W'(random.next()) : (random.chance(50) ? '1 : '0);
      mask.dport = random.chance(30) ? PORT_W'(random.next()) : (random.chance(50) ? '1 : '0);
      mask.dscp  = random.chance(50) ? '1 : '0;
      return mask;
    endfunction

    function void set_tuple(int unsigned tuple, family_e family, acl_key_t mask);
      env.cfg.tuples[tuple].valid  = 1'b1;
      env.cfg.tuples[tuple].family = family;
      env.cfg.tuples[tuple].mask   = mask;
    endfunction

    function void random_ranges();
      foreach (env.cfg.ranges[index]) begin
        int unsigned low;
        int unsigned span;
        low = random.below(1 << PORT_W);
        case (random.below(
            3
        ))
          0: span = 0;
          1: span = random.below(64);
          default: span = random.below(1 << PORT_W);
        endcase
        env.cfg.ranges[index].field = random.chance(50) ? RANGE_SPORT : RANGE_DPORT;
        env.cfg.ranges[index].low   = PORT_W'(low);
        env.cfg.ranges[index].high  = (low + span > 16'hffff) ? 16'hffff : PORT_W'(low + span);
      end
    endfunction

    function void random_config(bit force_v6);
      env.cfg.clear();
      for (int unsigned pair = 0; pair < ACL_TUPLES / 2; pair++) begin
        if ((force_v6 && pair == 0) || random.chance(35)) begin
          set_tuple(2 * pair, FAMILY_V6, random_mask(FAMILY_V6));
        end else begin
          if (random.chance(80)) set_tuple(2 * pair, FAMILY_V4, random_mask(FAMILY_V4));
          if (random.chance(80)) set_tuple(2 * pair + 1, FAMILY_V4, random_mask(FAMILY_V4));
        end
      end
      random_ranges();
    endfunction

    // Mostly a few small priorities, so ties are common, and some across the whole range
    function int unsigned random_prio();
      if (random.chance(75)) return random.below(4);
      return random.below(1 << PRIO_W);
    endfunction

    function acl_tb_rule make_rule(int unsigned tuple, acl_key_t packet, int unsigned prio);
      acl_tb_rule rule;
      rule = new();
      rule.tuple = tuple;
      rule.family = env.cfg.tuples[tuple].family;
      rule.rule = '0;
      rule.rule.key = packet & env.cfg.tuples[tuple].mask;
      if (rule.family == FAMILY_V4) begin
        rule.rule.key.src[ADDR_W-1:V4_ADDR_W] = '0;
        rule.rule.key.dst[ADDR_W-1:V4_ADDR_W] = '0;
      end
      rule.rule.rule_id = new_rule_id();
      rule.rule.prio = PRIO_W'(prio);
      rule.rule.action = ACTION_W'(random.next());
      return rule;
    endfunction

    // Reference a range, usually one that the packet hits
    function range_ref_t pick_range(acl_key_t packet);
      range_ref_t range_reference;
      range_reference.valid = 1'b1;
      range_reference.index = RANGE_INDEX_W'(random.below(RANGES));
      if (random.chance(70)) begin
        for (int unsigned attempt = 0; attempt < RANGES; attempt++) begin
          if (env.cfg.range_hit(range_reference.index, packet)) break;
          range_reference.index++;
        end
      end
      return range_reference;
    endfunction

    // Move a port onto or next to a range boundary
    function acl_key_t near_boundary(acl_key_t packet);
      acl_key_t key;
      range_cfg_t range;
      logic [PORT_W-1:0] port;
      key   = packet;
      range = env.cfg.ranges[random.below(RANGES)];
      case (random.below(
          4
      ))
        0: port = range.low - 1'b1;
        1: port = range.low;
        2: port = range.high;
        default: port = range.high + 1'b1;
      endcase
      if (range.field == RANGE_SPORT) key.sport = port;
      else key.dport = port;
      return key;
    endfunction

    function acl_key_t perturb(acl_key_t packet, family_e family);
      acl_key_t key;
      key = packet;
      if (random.chance(40)) key.dscp = DSCP_W'(random.next());
      if (random.chance(20)) key.sport = PORT_W'(random.next());
      if (random.chance(20)) key.dport = PORT_W'(random.next());
      if (random.chance(20)) begin
        int unsigned flip;
        flip = random.below(family == FAMILY_V4 ? V4_ADDR_W : ADDR_W);
        key.src[flip] = ~key.src[flip];
      end
      if (random.chance(10)) key.proto = PROTO_W'(random.next());
      if (random.chance(30)) key = near_boundary(key);
      return key;
    endfunction

    function int unsigned count_active(family_e family);
      int unsigned count;
      count = 0;
      for (int unsigned tuple = 0; tuple < ACL_TUPLES; tuple++) begin
        if (env.cfg.active(tuple, family)) count++;
      end
      return count;
    endfunction

    function int unsigned pick_tuple(family_e family);
      int unsigned choice;
      choice = random.below(count_active(family));
      for (int unsigned tuple = 0; tuple < ACL_TUPLES; tuple++) begin
        if (env.cfg.active(tuple, family)) begin
          if (choice == 0) return tuple;
          choice--;
        end
      end
      return 0;
    endfunction

    function void report(string name, int unsigned passed_before, int unsigned failed_before);
      $display("[%0d] %s: %0d checks passed, %0d failed, %0d rules stored, %0d stash entries used",
               env.cycle, name, env.passed - passed_before, env.failed - failed_before,
               env.model.rules.size(), stash_count());
    endfunction

    function int unsigned stash_count();
      int unsigned count;
      count = 0;
      foreach (env.stash_used[index]) if (env.stash_used[index]) count++;
      return count;
    endfunction

    // One IPv4 tuple, masked fields, family and valid bit
    task test_v4_basic();
      int unsigned passed_before;
      int unsigned failed_before;
      acl_key_t mask;
      acl_key_t packet;
      acl_key_t other;
      acl_tb_rule rule;
      bit stored;
      passed_before = env.passed;
      failed_before = env.failed;
      $display("[%0d] test_v4_basic: start", env.cycle);
      env.reset();
      env.cfg.clear();
      mask = '1;
      mask.dscp = '0;
      mask.src = prefix_mask(24, V4_ADDR_W);
      set_tuple(0, FAMILY_V4, mask);
      env.apply_config();

      packet = random_key(FAMILY_V4);
      env.probe_expect(packet, FAMILY_V4, 1'b0, '0, "empty table");
      env.drain();

      rule = make_rule(0, packet, 5);
      env.insert(rule, 1'b0, stored);
      env.probe_expect(packet, FAMILY_V4, 1'b1, rule.rule.rule_id, "exact packet");
      other = packet;
      other.dscp = ~packet.dscp;
      other.src[3:0] = ~packet.src[3:0];
      env.probe_expect(other, FAMILY_V4, 1'b1, rule.rule.rule_id, "masked-out bits differ");
      other = packet;
      other.dst[0] = ~packet.dst[0];
      env.probe_expect(other, FAMILY_V4, 1'b0, '0, "destination differs");
      other = packet;
      other.src[30] = ~packet.src[30];
      env.probe_expect(other, FAMILY_V4, 1'b0, '0, "source prefix differs");
      env.probe_expect(packet, FAMILY_V6, 1'b0, '0, "IPv6 packet on an IPv4 tuple");
      env.drain();

      // Clear only the valid bit, so a stale payload stays in the slot
      env.remove(rule);
      env.probe_expect(packet, FAMILY_V4, 1'b0, '0, "rule removed");
      env.drain();
      report("test_v4_basic", passed_before, failed_before);
    endtask

    // IPv6 rule across a tuple pair, found only when both halves are valid
    task test_v6_pair();
      int unsigned passed_before;
      int unsigned failed_before;
      acl_key_t packet;
      acl_key_t mask;
      acl_tb_rule rule;
      int unsigned way;
      int unsigned row;
      int unsigned slot;
      int unsigned low_bank;
      acl_row_t low_row;
      acl_row_t high_row;
      passed_before = env.passed;
      failed_before = env.failed;
      $display("[%0d] test_v6_pair: start", env.cycle);
      env.reset();
      env.cfg.clear();
      mask = '1;
      mask.src = prefix_mask(64, ADDR_W);
      set_tuple(2, FAMILY_V6, mask);
      set_tuple(4, FAMILY_V4, '1);
      env.apply_config();

      packet = random_key(FAMILY_V6);
      rule   = make_rule(2, packet, 9);
      void'(env.find_slot(rule, way, row, slot));
      low_bank = env.bank_of(2, way);

      // Write the low half alone first
      low_row = env.shadow[low_bank][row];
      low_row[slot] = '{valid: 1'b1, payload: rule.rule[ACL_PAYLOAD_W-1:0]};
      env.write_row(low_bank, row, low_row);
      env.probe_expect(packet, FAMILY_V6, 1'b0, '0, "low half only");
      env.drain();

      // Then the high half, which completes the rule
      high_row = env.shadow[low_bank+ACL_WAYS][row];
      high_row[slot] = '{valid: 1'b1, payload: rule.rule[ACL_RULE_W-1:ACL_PAYLOAD_W]};
      env.write_row(low_bank + ACL_WAYS, row, high_row);
      rule.where = WHERE_BANK;
      rule.way   = way;
      rule.row   = row;
      rule.slot  = slot;
      env.model.add(rule);
      env.probe_expect(packet, FAMILY_V6, 1'b1, rule.rule.rule_id, "both halves");
      packet.src[0] = ~packet.src[0];
      env.probe_expect(packet, FAMILY_V6, 1'b1, rule.rule.rule_id, "low source bits masked");
      packet.dst[100] = ~packet.dst[100];
      env.probe_expect(packet, FAMILY_V6, 1'b0, '0, "high destination bit differs");
      packet.dst[100] = ~packet.dst[100];
      env.probe_expect(packet, FAMILY_V4, 1'b0, '0, "IPv4 packet on an IPv6 tuple");
      env.drain();

      // Clear the high half alone
      high_row[slot].valid = 1'b0;
      env.write_row(low_bank + ACL_WAYS, row, high_row);
      env.model.remove(rule);
      env.probe_expect(packet, FAMILY_V6, 1'b0, '0, "high half cleared");
      env.drain();
      report("test_v6_pair", passed_before, failed_before);
    endtask

    // Range references at the range boundaries
    task test_ranges();
      int unsigned passed_before;
      int unsigned failed_before;
      acl_key_t packet;
      acl_key_t probe;
      acl_tb_rule rule;
      bit stored;
      passed_before = env.passed;
      failed_before = env.failed;
      $display("[%0d] test_ranges: start", env.cycle);
      env.reset();
      env.cfg.clear();
      set_tuple(1, FAMILY_V4,
                '{vrf: '1, src: '1, dst: '1, proto: '1, sport: '0, dport: '0, dscp: '0});
      env.cfg.ranges[5]  = '{field: RANGE_DPORT, low: 16'd1000, high: 16'd2000};
      env.cfg.ranges[9]  = '{field: RANGE_SPORT, low: 16'd53, high: 16'd53};
      env.cfg.ranges[63] = '{field: RANGE_SPORT, low: 16'd0, high: 16'hffff};
      env.apply_config();

      packet = random_key(FAMILY_V4);
      packet.sport = 16'd53;
      packet.dport = 16'd1500;
      rule = make_rule(1, packet, 3);
      rule.rule.range0 = '{valid: 1'b1, index: 6'd5};
      rule.rule.range1 = '{valid: 1'b1, index: 6'd9};
      env.insert(rule, 1'b0, stored);

      probe = packet;
      probe.dport = 16'd999;
      env.probe_expect(probe, FAMILY_V4, 1'b0, '0, "dport below range");
      probe.dport = 16'd1000;
      env.probe_expect(probe, FAMILY_V4, 1'b1, rule.rule.rule_id, "dport at range low");
      probe.dport = 16'd2000;
      env.probe_expect(probe, FAMILY_V4, 1'b1, rule.rule.rule_id, "dport at range high");
      probe.dport = 16'd2001;
      env.probe_expect(probe, FAMILY_V4, 1'b0, '0, "dport above range");
      probe.dport = 16'd1500;
      probe.sport = 16'd54;
      env.probe_expect(probe, FAMILY_V4, 1'b0, '0, "sport outside second range");
      probe.sport = 16'd52;
      env.probe_expect(probe, FAMILY_V4, 1'b0, '0, "sport below second range");
      env.drain();

      // Unused reference slots do not depend on their index
      rule = make_rule(1, packet, 1);
      rule.rule.range0 = '{valid: 1'b0, index: 6'd9};
      rule.rule.range1 = '{valid: 1'b1, index: 6'd63};
      env.insert(rule, 1'b1, stored);
      probe = packet;
      probe.sport = 16'd54;
      env.probe_expect(probe, FAMILY_V4, 1'b1, rule.rule.rule_id, "invalid reference ignored");
      env.drain();
      report("test_ranges", passed_before, failed_before);
    endtask

    // Stash entries beating and losing to bank entries, ties on priority
    task test_priority();
      int unsigned passed_before;
      int unsigned failed_before;
      acl_key_t packet;
      acl_tb_rule bank_rule;
      acl_tb_rule stash_rule;
      acl_tb_rule other;
      bit stored;
      passed_before = env.passed;
      failed_before = env.failed;
      $display("[%0d] test_priority: start", env.cycle);
      env.reset();
      env.cfg.clear();
      set_tuple(0, FAMILY_V4, '1);
      set_tuple(1, FAMILY_V4,
                '{vrf: '1, src: '1, dst: '0, proto: '0, sport: '0, dport: '0, dscp: '0});
      set_tuple(6, FAMILY_V6, '1);
      env.apply_config();
      packet = random_key(FAMILY_V4);

      bank_rule = make_rule(0, packet, 10);
      bank_rule.rule.rule_id = 14'd500;
      env.insert(bank_rule, 1'b0, stored);

      stash_rule = make_rule(1, packet, 20);
      stash_rule.rule.rule_id = 14'd600;
      env.insert(stash_rule, 1'b1, stored);
      env.probe_expect(packet, FAMILY_V4, 1'b1, 14'd600, "stash priority above bank");
      env.drain();
      env.remove(stash_rule);

      stash_rule = make_rule(1, packet, 10);
      stash_rule.rule.rule_id = 14'd499;
      env.insert(stash_rule, 1'b1, stored);
      env.probe_expect(packet, FAMILY_V4, 1'b1, 14'd499, "equal priority, stash has lower ID");
      env.drain();
      env.remove(stash_rule);

      stash_rule = make_rule(1, packet, 10);
      stash_rule.rule.rule_id = 14'd501;
      env.insert(stash_rule, 1'b1, stored);
      env.probe_expect(packet, FAMILY_V4, 1'b1, 14'd500, "equal priority, bank has lower ID");
      env.drain();
      env.remove(stash_rule);

      stash_rule = make_rule(1, packet, 9);
      stash_rule.rule.rule_id = 14'd1;
      env.insert(stash_rule, 1'b1, stored);
      env.probe_expect(packet, FAMILY_V4, 1'b1, 14'd500, "bank priority above stash");
      env.drain();

      // Extremes of priority and rule ID
      other = make_rule(1, packet, 16'hffff);
      other.rule.rule_id = 14'h3fff;
      env.insert(other, 1'b0, stored);
      env.probe_expect(packet, FAMILY_V4, 1'b1, 14'h3fff, "top priority, top ID");
      env.drain();
      other = make_rule(0, packet, 16'hffff);
      other.rule.rule_id = 14'd0;
      env.insert(other, 1'b1, stored);
      env.probe_expect(packet, FAMILY_V4, 1'b1, 14'd0, "top priority, ID zero");
      env.drain();

      // Stash entry of an inactive tuple and of the wrong family
      other = make_rule(6, random_key(FAMILY_V6), 16'hffff);
      env.insert(other, 1'b1, stored);
      env.probe_expect(packet, FAMILY_V4, 1'b1, 14'd0, "IPv6 stash entry ignored");
      env.drain();

      // Priorities that differ only in the top bit
      env.reset();
      other = make_rule(1, packet, 16'h8000);
      env.insert(other, 1'b1, stored);
      stash_rule = make_rule(0, packet, 16'h7fff);
      stash_rule.rule.rule_id = 14'd0;
      env.insert(stash_rule, 1'b0, stored);
      env.probe_expect(packet, FAMILY_V4, 1'b1, other.rule.rule_id, "top priority bit");
      env.drain();

      // Many equal priorities, one per bank slot and stash entry
      env.reset();
      env.cfg.clear();
      for (int unsigned tuple = 0; tuple < ACL_TUPLES; tuple++) begin
        set_tuple(tuple, FAMILY_V4, random_mask(FAMILY_V4));
      end
      env.apply_config();
      packet = random_key(FAMILY_V4);
      for (int unsigned count = 0; count < 96; count++) begin
        other = make_rule(count % ACL_TUPLES, packet, 7);
        other.rule.range0 = '{valid: 1'b1, index: RANGE_INDEX_W'(count % RANGES)};
        env.insert(other, 1'b0, stored);
      end
      for (int unsigned index = 0; index < RANGES; index++) begin
        env.cfg.ranges[index] = '{field: RANGE_SPORT, low: 16'd0, high: 16'hffff};
      end
      env.apply_config();
      for (int unsigned count = 0; count < 64; count++) begin
        env.cfg.ranges[random.below(RANGES)].high = 16'd0;
        env.apply_config();
        env.probe(packet, FAMILY_V4);
        env.drain();
      end
      report("test_priority", passed_before, failed_before);
    endtask

    // Rules of tuples that are inactive for the packet, in banks and in the stash
    task test_inactive();
      int unsigned passed_before;
      int unsigned failed_before;
      acl_key_t coarse;
      acl_key_t v4_packet;
      acl_key_t v6_packet;
      acl_tb_rule v4_bank;
      acl_tb_rule v4_stash;
      acl_tb_rule v6_bank;
      acl_tb_rule v6_stash;
      acl_tb_rule stale;
      bit stored;
      passed_before = env.passed;
      failed_before = env.failed;
      $display("[%0d] test_inactive: start", env.cycle);
      env.reset();
      env.cfg.clear();
      coarse = '0;
      coarse.vrf = '1;
      coarse.proto = '1;
      set_tuple(0, FAMILY_V4, coarse);
      set_tuple(2, FAMILY_V6, coarse);
      env.apply_config();
      v4_packet = random_key(FAMILY_V4);
      v4_packet.vrf = 10'd5;
      v4_packet.proto = 8'd6;
      v6_packet = random_key(FAMILY_V6);
      v6_packet.vrf = 10'd5;
      v6_packet.proto = 8'd6;

      v4_bank = make_rule(0, v4_packet, 5);
      env.insert(v4_bank, 1'b0, stored);
      v4_stash = make_rule(0, v4_packet, 7);
      env.insert(v4_stash, 1'b1, stored);
      v6_bank = make_rule(2, v6_packet, 2);
      env.insert(v6_bank, 1'b0, stored);
      v6_stash = make_rule(2, v6_packet, 1);
      env.insert(v6_stash, 1'b1, stored);

      // A stale entry of an unconfigured tuple, whose zero key would match anything
      stale = make_rule(4, v4_packet, 16'hffff);
      env.insert(stale, 1'b1, stored);

      // Alternate families, so each lookup finds the other family's row in the bank output
      for (int unsigned count = 0; count < 6; count++) begin
        env.probe_expect(v4_packet, FAMILY_V4, 1'b1, v4_stash.rule.rule_id, "IPv4 after IPv6");
        env.probe_expect(v6_packet, FAMILY_V6, 1'b1, v6_bank.rule.rule_id, "IPv6 after IPv4");
      end
      env.drain();
      env.remove(v4_stash);
      env.remove(v6_bank);
      for (int unsigned count = 0; count < 6; count++) begin
        env.probe_expect(v4_packet, FAMILY_V4, 1'b1, v4_bank.rule.rule_id, "IPv4 bank rule");
        env.probe_expect(v6_packet, FAMILY_V6, 1'b1, v6_stash.rule.rule_id, "IPv6 stash rule");
      end
      env.drain();
      report("test_inactive", passed_before, failed_before);
    endtask

    // Random tuples, masks, ranges and rules, then deletes and reinserts
    task test_random(int unsigned round);
      int unsigned passed_before;
      int unsigned failed_before;
      acl_key_t seeds[$];
      family_e seed_families[$];
      acl_tb_rule stored_rules[$];
      bit stored;
      passed_before = env.passed;
      failed_before = env.failed;
      $display("[%0d] test_random round %0d: start", env.cycle, round);
      env.reset();
      random_config(round % 2 == 0);
      env.apply_config();

      // Groups of rules around shared seed packets
      for (int unsigned group = 0; group < 64; group++) begin
        family_e family;
        acl_key_t packet;
        int unsigned tuples;
        family = random.chance(50) ? FAMILY_V4 : FAMILY_V6;
        if (count_active(family) == 0) family = (family == FAMILY_V4) ? FAMILY_V6 : FAMILY_V4;
        if (count_active(family) == 0) continue;
        packet = random_key(family);
        seeds.push_back(packet);
        seed_families.push_back(family);
        tuples = 1 + random.below(3);
        for (int unsigned count = 0; count < tuples; count++) begin
          int unsigned tuple;
          int unsigned variants;
          tuple = pick_tuple(family);
          variants = random.chance(10) ? 6 : 1 + random.below(3);
          for (int unsigned variant = 0; variant < variants; variant++) begin
            acl_tb_rule rule;
            rule = make_rule(tuple, packet, random_prio());
            if (variant > 0 || random.chance(30)) rule.rule.range0 = pick_range(packet);
            if (random.chance(20)) rule.rule.range1 = pick_range(packet);
            env.insert(rule, random.chance(10), stored);
            if (stored) stored_rules.push_back(rule);
          end
        end
      end
      $display("[%0d] test_random round %0d: %0d rules stored, %0d in the stash", env.cycle, round,
               env.model.rules.size(), stash_count());

      probe_batch(seeds, seed_families, 1500);

      // Delete about half the rules
      for (int unsigned index = 0; index < stored_rules.size(); index++) begin
        if (random.chance(50)) begin
          env.remove(stored_rules[index]);
          stored_rules.delete(index);
          index--;
        end
      end
      $display("[%0d] test_random round %0d: %0d rules after deletes", env.cycle, round,
               env.model.rules.size());
      probe_batch(seeds, seed_families, 800);

      // Reinsert around the same seeds, more of them into the stash
      for (int unsigned count = 0; count < 80; count++) begin
        int unsigned choice;
        acl_tb_rule  rule;
        choice = random.below(seeds.size());
        if (count_active(seed_families[choice]) == 0) continue;
        rule = make_rule(pick_tuple(seed_families[choice]), seeds[choice], random_prio());
        if (random.chance(40)) rule.rule.range0 = pick_range(seeds[choice]);
        env.insert(rule, random.chance(30), stored);
      end
      probe_batch(seeds, seed_families, 800);
      report($sformatf("test_random round %0d", round), passed_before, failed_before);
    endtask

    task probe_batch(acl_key_t seeds[$], family_e seed_families[$], int unsigned count);
      for (int unsigned index = 0; index < count; index++) begin
        if (seeds.size() > 0 && random.chance(75)) begin
          int unsigned choice;
          choice = random.below(seeds.size());
          env.probe(perturb(seeds[choice], seed_families[choice]), seed_families[choice]);
        end else begin
          family_e family;
          family = random.chance(50) ? FAMILY_V4 : FAMILY_V6;
          env.probe(random_key(family), family);
        end
        if (env.pending.size() > 8) env.wait_cycles(8);
      end
      env.drain();
    endtask

    // Moves between slots and the stash while lookups run in every cycle
    task test_moves();
      int unsigned passed_before;
      int unsigned failed_before;
      bit stored;
      passed_before = env.passed;
      failed_before = env.failed;
      $display("[%0d] test_moves: start", env.cycle);
      env.reset();
      env.cfg.clear();
      set_tuple(0, FAMILY_V4, random_mask(FAMILY_V4));
      set_tuple(1, FAMILY_V4, random_mask(FAMILY_V4));
      set_tuple(2, FAMILY_V6, random_mask(FAMILY_V6));
      set_tuple(5, FAMILY_V4, random_mask(FAMILY_V4));
      set_tuple(6, FAMILY_V6, random_mask(FAMILY_V6));
      random_ranges();
      env.apply_config();
      for (int unsigned count = 0; count < 24; count++) begin
        family_e family;
        acl_tb_rule rule;
        family = (count % 3 == 0) ? FAMILY_V6 : FAMILY_V4;
        rule   = make_rule(pick_tuple(family), random_key(family), random.below(3));
        env.insert(rule, 1'b0, stored);
        if (stored) moving.push_back(rule);
      end

      feeding = 1'b1;
      fork
        feed_moving();
      join_none

      // Aim most lookups at the rule being moved
      for (int unsigned step = 0; step < 240; step++) begin
        int unsigned kind;
        current = moving[random.below(moving.size())];
        kind = random.below(3);
        env.wait_cycles(4);
        case (kind)
          0: env.move_to_stash(current, random.chance(50));
          1: env.move_to_bank(current, random.chance(50));
          default: env.move_way(current);
        endcase
        env.wait_cycles(random.below(8));
      end
      feeding = 1'b0;
      current = null;
      env.wait_cycles(2);
      env.drain();
      report("test_moves", passed_before, failed_before);
    endtask

    // Keep the probe queue full with packets of the moving rules
    task feed_moving();
      while (feeding) begin
        while (env.pending.size() < 4) begin
          acl_tb_rule rule;
          acl_key_t   packet;
          rule = moving[random.below(moving.size())];
          if (current != null && random.chance(75)) rule = current;
          packet = random_key(rule.family) & ~env.cfg.tuples[rule.tuple].mask;
          packet = packet | rule.rule.key;
          if (rule.family == FAMILY_V4) begin
            packet.src[ADDR_W-1:V4_ADDR_W] = '0;
            packet.dst[ADDR_W-1:V4_ADDR_W] = '0;
          end
          env.probe(packet, rule.family);
        end
        env.wait_cycles(1);
      end
    endtask

    // Reset with lookups in flight, then traffic and a stash write right after the sweep
    task test_reset_traffic();
      int unsigned passed_before;
      int unsigned failed_before;
      acl_key_t packet;
      acl_tb_rule rule;
      bit stored;
      passed_before = env.passed;
      failed_before = env.failed;
      $display("[%0d] test_reset_traffic: start", env.cycle);
      env.reset();
      env.cfg.clear();
      set_tuple(0, FAMILY_V4, '1);
      env.apply_config();
      packet = random_key(FAMILY_V4);
      rule   = make_rule(0, packet, 4);
      env.insert(rule, 1'b0, stored);
      rule = make_rule(0, random_key(FAMILY_V4), 4);
      env.insert(rule, 1'b1, stored);
      for (int unsigned count = 0; count < 40; count++) env.probe(packet, FAMILY_V4);
      env.wait_cycles(20);

      // Drop everything in flight; no stale verdict may follow
      env.start_reset();
      env.wait_cycles(RESET_CYCLES + 2);

      // Request a stash write during the sweep and probe from its first free cycle
      env.probe_expect(packet, FAMILY_V4, 1'b0, '0, "first lookup after the sweep");
      rule = make_rule(0, packet, 8);
      env.stash_used[3] = 1'b1;
      rule.where = WHERE_STASH;
      rule.stash_index = 3;
      env.write_stash(3, env.stash_entry_of(rule, 1'b1), SWEEP_ROWS + 2 * SLOT_PERIOD);
      env.check(env.stash_ack_cycle > env.sweep_end_cycle, "stash write acked during the sweep");
      env.check(env.stash_ack_cycle <= env.sweep_end_cycle + SLOT_PERIOD,
                "stash write not acked in the first update cycle after the sweep");
      env.model.add(rule);
      env.drain();
      env.probe_expect(packet, FAMILY_V4, 1'b1, rule.rule.rule_id, "stash entry after the sweep");
      env.drain();
      report("test_reset_traffic", passed_before, failed_before);
    endtask

    task run();
      fork
        env.run_kernel();
      join_none
      test_v4_basic();
      test_v6_pair();
      test_ranges();
      test_priority();
      test_inactive();
      for (int unsigned round = 0; round < 6; round++) test_random(round);
      test_moves();
      test_reset_traffic();
      $display("verdicts checked: %0d, of which %0d hits", env.verdicts, env.verdict_hits);
      $display("%0d passed, %0d failed", env.passed, env.failed);
    endtask
  endclass

endpackage

// ACL update engine unit test

package fhd_aupd_test_pkg;
  import fhd_pkg::*;
  import fhd_aupd_ref_pkg::*;

  localparam logic [PHASE_W-1:0] TABLE_PHASE = update_phase(OFS_PROBE);
  localparam int unsigned RANDOM_ACL_INSERTS = 500;
  localparam int unsigned RANDOM_HOST_INSERTS = 300;
  localparam int unsigned COMMAND_TIMEOUT = SWEEP_ROWS + 2000;
  localparam int unsigned ACL_TABLE_SLOTS = ACL_WAYS * ACL_ROWS * ACL_SLOTS;
  localparam int unsigned HOST_RATED = 32768;
  localparam int unsigned FILL_CHECK_PERIOD = 2048;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam longint unsigned STALL_LIMIT = 200_000;
  localparam longint unsigned CYCLE_LIMIT = 1_500_000;
  localparam longint unsigned FILL_CYCLE_LIMIT = 8_000_000;

  // Outcome of the reference path search over the current tables
  typedef struct {
    bit          root_free;
    bit          found;
    int unsigned min_depth;
    bit          depths[int unsigned];
  } search_result_t;

  // A rule or host route whose presence is probed while a command runs
  typedef struct {
    acl_rule_t rule;
    host_key_t key;
    logic [NEXT_HOP_W-1:0] next_hop;
    int unsigned bucket[2];
  } watched_t;

  class fhd_aupd_test;
    virtual fhd_aupd_tb_if vif;
    fhd_aupd_model model;
    int unsigned passed;
    int unsigned failed;
    acl_row_t acl_image[ACL_BANKS][ACL_ROWS];
    acl_rule_t spill_first;
    acl_rule_t spill_last;
    host_key_t colliding_hosts[$];
    int unsigned refills;

    // Shadow of the tables, kept from the writes seen on the update ports
    acl_row_t acl_shadow[ACL_BANKS][ACL_ROWS];
    host_row_t host_shadow[HOST_WAYS][HOST_ROWS];
    acl_row_t acl_before[int unsigned];
    host_row_t host_before[int unsigned];
    int unsigned table_writes;
    int unsigned write_banks[$];
    int unsigned write_rows[$];
    bit write_host[$];

    // Probes of moving entries and move statistics
    bit watch_stop;
    int unsigned probes;
    int unsigned lost;
    int unsigned move_inserts;
    int unsigned moves_total;
    int unsigned moves_max;

    // IPv6 inserts placed otherwise than the model
    int unsigned v6_differences;

    function new(virtual fhd_aupd_tb_if vif);
      this.vif = vif;
      model = new();
      passed = 0;
      failed = 0;
      refills = 0;
      probes = 0;
      lost = 0;
      move_inserts = 0;
      moves_total = 0;
      moves_max = 0;
      v6_differences = 0;
      clear_shadow();
    endfunction

    function void clear_shadow();
      for (int b = 0; b < ACL_BANKS; b++) begin
        for (int row = 0; row < ACL_ROWS; row++) begin
          acl_shadow[b][row] = '0;
        end
      end
      for (int w = 0; w < HOST_WAYS; w++) begin
        for (int row = 0; row < HOST_ROWS; row++) begin
          host_shadow[w][row] = '0;
        end
      end
      start_record();
    endfunction

    // Forget the writes of the previous command
    function void start_record();
      acl_before.delete();
      host_before.delete();
      table_writes = 0;
      write_banks.delete();
      write_rows.delete();
      write_host.delete();
    endfunction

    // Follow every granted table write, keeping the row as it was before the command
    task monitor_writes();
      forever begin
        @(negedge vif.clk);
        for (int b = 0; b < ACL_BANKS; b++) begin
          if (vif.acl_write[b]) begin
            int unsigned row;
            row = vif.acl_write_addr[b];
            if (!acl_before.exists(b * ACL_ROWS + row)) begin
              acl_before[b*ACL_ROWS+row] = acl_shadow[b][row];
            end
            acl_shadow[b][row] = vif.acl_write_data[b];
            table_writes++;
            write_banks.push_back(b);
            write_rows.push_back(row);
            write_host.push_back(1'b0);
          end
        end
        for (int w = 0; w < HOST_WAYS; w++) begin
          if (vif.host_write[w]) begin
            int unsigned row;
            row = vif.host_write_addr[w];
            if (!host_before.exists(w * HOST_ROWS + row)) begin
              host_before[w*HOST_ROWS+row] = host_shadow[w][row];
            end
            host_shadow[w][row] = vif.host_write_data[w];
            table_writes++;
            write_banks.push_back(w);
            write_rows.push_back(row);
            write_host.push_back(1'b1);
          end
        end
      end
    endtask

    function acl_row_t acl_old_row(input int unsigned bank, input int unsigned row);
      return acl_before.exists(bank * ACL_ROWS + row) ? acl_before[bank*ACL_ROWS+row] :
          acl_shadow[bank][row];
    endfunction

    function host_row_t host_old_row(input int unsigned way, input int unsigned row);
      return host_before.exists(way * HOST_ROWS + row) ? host_before[way*HOST_ROWS+row] :
          host_shadow[way][row];
    endfunction

    // Slot contents of a tuple's way, both halves for IPv6
    function bit acl_slot_used(input acl_row_t rows[2], input int unsigned slot);
      return rows[0][slot].valid || rows[1][slot].valid;
    endfunction

    function acl_rule_t acl_slot_rule(input acl_row_t rows[2], input int unsigned slot,
                                      input bit wide);
      return wide ? unpack_v6_rule(rows[1][slot].payload, rows[0][slot].payload) :
          unpack_v4_rule(rows[0][slot].payload);
    endfunction

    function void acl_shadow_rows(input int unsigned tuple, input bit wide, input int unsigned way,
                                  input int unsigned row, output acl_row_t rows[2]);
      rows[0] = acl_shadow[2*tuple+way][row];
      rows[1] = wide ? acl_shadow[2*tuple+2+way][row] : '0;
    endfunction

    function void acl_before_rows(input int unsigned tuple, input bit wide, input int unsigned way,
                                  input int unsigned row, output acl_row_t rows[2]);
      rows[0] = acl_old_row(2 * tuple + way, row);
      rows[1] = wide ? acl_old_row(2 * tuple + 2 + way, row) : '0;
    endfunction

    // Plain breadth-first search for the shortest path, used to judge a spill: one list per way,
    // no bucket listed twice, and a bucket with a free slot ending its branch
    function void search_paths(
        input bit host, input int unsigned tuple, input bit wide, input int unsigned root0,
        input int unsigned root1, output search_result_t result,
        input int unsigned list_limit = SEARCH_LIST, input int unsigned depth_limit = SEARCH_DEPTH);
      int unsigned bucket_list[2][$];
      int unsigned depth_list[2][$];
      bit listed[2][int unsigned];
      int unsigned head[2];
      result.root_free = 1'b0;
      result.found = 1'b0;
      result.min_depth = 0;
      result.depths.delete();
      bucket_list[0].push_back(root0);
      bucket_list[1].push_back(root1);
      depth_list[0].push_back(0);
      depth_list[1].push_back(0);
      listed[0][root0] = 1'b1;
      listed[1][root1] = 1'b1;
      head = '{0, 0};
      while (head[0] < bucket_list[0].size() || head[1] < bucket_list[1].size()) begin
        for (int w = 0; w < 2; w++) begin
          int unsigned row;
          int unsigned depth;
          bit used[2];
          int unsigned other[2];
          acl_row_t rows[2];
          if (head[w] >= bucket_list[w].size()) begin
            continue;
          end
          row   = bucket_list[w][head[w]];
          depth = depth_list[w][head[w]];
          head[w]++;
          if (!host) begin
            acl_shadow_rows(tuple, wide, w, row, rows);
          end
          for (int s = 0; s < 2; s++) begin
            if (host) begin
              used[s] = host_shadow[w][row][s].valid;
              other[s] =
                  host_bucket({host_shadow[w][row][s].vrf, host_shadow[w][row][s].addr}, 1 - w);
            end else begin
              used[s]  = acl_slot_used(rows, s);
              other[s] = acl_bucket(acl_slot_rule(rows, s, wide).key, 1 - w);
            end
          end
          if (!used[0] || !used[1]) begin
            result.root_free |= (depth == 0);
            result.min_depth = (!result.found || depth < result.min_depth) ? depth :
                result.min_depth;
            result.found = 1'b1;
            result.depths[depth] = 1'b1;
            continue;
          end
          if (depth >= depth_limit) begin
            continue;
          end
          for (int s = 0; s < 2; s++) begin
            if (!listed[1-w].exists(other[s]) && bucket_list[1-w].size() < list_limit) begin
              listed[1-w][other[s]] = 1'b1;
              bucket_list[1-w].push_back(other[s]);
              depth_list[1-w].push_back(depth + 1);
            end
          end
        end
      end
    endfunction

    // The engine's own search order for a host route. Reads go in rounds, one per update cycle,
    // and in each round a way reads the next bucket of its list if that bucket was listed two
    // rounds before or earlier. The candidate buckets are round 0. The entries of the rows read
    // in a round are hashed in the order way 0 slot 0, way 1 slot 0, way 0 slot 1, way 1 slot 1.
    // A host bucket with a free slot ends the search when it is read.
    function void host_search(input int unsigned root0, input int unsigned root1,
                              output search_result_t result);
      int unsigned bucket_list[2][$];
      int unsigned depth_list[2][$];
      int round_list[2][$];
      bit listed[2][int unsigned];
      int unsigned head[2];
      bit reading[2];
      int unsigned row[2];
      int unsigned depth[2];
      int round;
      result.root_free = 1'b0;
      result.found = 1'b0;
      result.min_depth = 0;
      result.depths.delete();
      for (int w = 0; w < 2; w++) begin
        row[w] = (w == 0) ? root0 : root1;
        bucket_list[w].push_back(row[w]);
        depth_list[w].push_back(0);
        round_list[w].push_back(-2);
        listed[w][row[w]] = 1'b1;
        head[w] = 1;
        reading[w] = 1'b1;
        depth[w] = 0;
      end
      round = 0;
      forever begin
        bit used[2][2];
        int unsigned other[2][2];

        // Look at the rows of this round
        for (int w = 0; w < 2; w++) begin
          if (!reading[w]) begin
            continue;
          end
          for (int s = 0; s < 2; s++) begin
            used[w][s] = host_shadow[w][row[w]][s].valid;
            other[w][s] =
                host_bucket({host_shadow[w][row[w]][s].vrf, host_shadow[w][row[w]][s].addr}, 1 - w);
          end
        end
        for (int w = 0; w < 2; w++) begin
          if (reading[w] && !(used[w][0] && used[w][1])) begin
            result.found = 1'b1;
            result.root_free = (depth[w] == 0);
            result.min_depth = depth[w];
            result.depths[depth[w]] = 1'b1;
            return;
          end
        end

        // List the children in hash order
        for (int s = 0; s < 2; s++) begin
          for (int w = 0; w < 2; w++) begin
            int unsigned child;
            int unsigned way;
            if (!reading[w] || depth[w] >= SEARCH_DEPTH) begin
              continue;
            end
            child = other[w][s];
            way   = 1 - w;
            if (listed[way].exists(child)) begin
              continue;
            end
            if (bucket_list[way].size() < SEARCH_LIST) begin
              listed[way][child] = 1'b1;
              bucket_list[way].push_back(child);
              depth_list[way].push_back(depth[w] + 1);
              round_list[way].push_back(round);
            end
          end
        end

        // Read the next bucket of each way that is ready
        round++;
        for (int w = 0; w < 2; w++) begin
          reading[w] = (head[w] < bucket_list[w].size()) && (round_list[w][head[w]] <= round - 2);
          if (reading[w]) begin
            row[w]   = bucket_list[w][head[w]];
            depth[w] = depth_list[w][head[w]];
            head[w]++;
          end
        end
        if (head[0] == bucket_list[0].size() && head[1] == bucket_list[1].size() &&
            !reading[0] && !reading[1]) begin
          return;
        end
      end
    endfunction

    // Probe moving entries through the lookup ports while a command runs. Every row that the
    // command writes adds the entries it held before the command to the probed list.
    task watch_moves(input bit host, input int unsigned tuple, input bit wide);
      watched_t hot[$];
      bit hot_seen[string];
      int unsigned seen_writes;
      int unsigned pending[$];
      longint unsigned pending_due[$];
      stash_entry_t [STASH_ENTRIES-1:0] stash_history[$];
      longint unsigned tick;
      int unsigned next;
      seen_writes = 0;
      next = 0;
      tick = 0;
      while (!watch_stop || pending.size() > 0) begin
        @(negedge vif.clk);
        tick++;

        // Keep the stash of the last LAT_ACL cycles. A probe sees the stash of the cycle after it.
        stash_history.push_back(vif.stash);
        if (stash_history.size() > LAT_ACL) begin
          void'(stash_history.pop_front());
        end
        if (pending.size() > 0 && pending_due[0] == tick) begin
          check_probe(host, tuple, wide, hot[pending[0]], stash_history[0]);
          void'(pending.pop_front());
          void'(pending_due.pop_front());
        end
        while (seen_writes < write_rows.size()) begin
          int unsigned bank;
          int unsigned row;
          int unsigned way;
          bank = write_banks[seen_writes];
          row  = write_rows[seen_writes];
          seen_writes++;
          way = bank % 2;
          if (write_host[seen_writes-1] != host || (!host && bank / 2 != tuple)) begin
            continue;
          end
          for (int s = 0; s < 2; s++) begin
            watched_t entry;
            string name;
            if (host) begin
              host_slot_t old;
              old = host_old_row(way, row) [s];
              if (!old.valid) begin
                continue;
              end
              entry.key = {old.vrf, old.addr};
              entry.next_hop = old.next_hop;
              entry.bucket[0] = host_bucket(entry.key, 0);
              entry.bucket[1] = host_bucket(entry.key, 1);
              name = $sformatf("%h", entry.key);
            end else begin
              acl_row_t rows[2];
              acl_before_rows(tuple, wide, way, row, rows);
              if (!acl_slot_used(rows, s)) begin
                continue;
              end
              entry.rule = acl_slot_rule(rows, s, wide);
              entry.bucket[0] = acl_bucket(entry.rule.key, 0);
              entry.bucket[1] = acl_bucket(entry.rule.key, 1);
              name = $sformatf("%h", entry.rule);
            end
            if (!hot_seen.exists(name)) begin
              hot_seen[name] = 1'b1;
              hot.push_back(entry);
            end
          end
        end
        vif.peek_acl_en  = 1'b0;
        vif.peek_host_en = 1'b0;
        if (!watch_stop && hot.size() > 0 && vif.phase != TABLE_PHASE) begin
          int unsigned index;
          index = next % hot.size();
          next++;
          pending.push_back(index);
          pending_due.push_back(tick + (host ? LAT_HOST : LAT_ACL));
          for (int w = 0; w < 2; w++) begin
            vif.peek_acl_addr[w]  = ACL_INDEX_W'(hot[index].bucket[w]);
            vif.peek_host_addr[w] = HOST_INDEX_W'(hot[index].bucket[w]);
          end
          if (host) begin
            vif.peek_host_en = 1'b1;
          end else begin
            vif.peek_acl_en = 1'b1;
          end
        end
      end
      vif.peek_acl_en  = 1'b0;
      vif.peek_host_en = 1'b0;
    endtask

    // Look for one probed entry in both of its rows, and in the stash for a rule
    function void check_probe(input bit host, input int unsigned tuple, input bit wide,
                              input watched_t entry,
                              input stash_entry_t [STASH_ENTRIES-1:0] stash);
      bit present;
      present = 1'b0;
      for (int w = 0; w < 2; w++) begin
        for (int s = 0; s < 2; s++) begin
          if (host) begin
            host_slot_t slot;
            slot = vif.host_rdata[w][s];
            present |= slot.valid && ({slot.vrf, slot.addr} == entry.key) &&
                (slot.next_hop == entry.next_hop);
          end else begin
            acl_row_t rows[2];
            rows[0] = vif.acl_rdata[2*tuple+w];
            rows[1] = wide ? vif.acl_rdata[2*tuple+2+w] : '0;
            present |= rows[0][s].valid && (!wide || rows[1][s].valid) && (acl_slot_rule(
                rows, s, wide
            ) == entry.rule);
          end
        end
      end
      if (!host) begin
        for (int i = 0; i < STASH_ENTRIES; i++) begin
          present |= stash[i].valid && (stash[i].tuple == TUPLE_W'(tuple)) &&
              (stash[i].rule == entry.rule);
        end
      end
      probes++;
      if (!present) begin
        lost++;
        check(1'b0, host ? $sformatf("host route %h missing from both rows during a move", entry.key
              ) : $sformatf("rule %0d missing from both rows during a move", entry.rule.rule_id));
      end
    endfunction

    // Compare the slots a command rewrote, before and after: one more entry than before, each
    // in its own bucket, and one slot per move plus the new entry's slot changed
    function void check_moves(input bit host, input int unsigned tuple, input bit wide,
                              input int unsigned moves, input string what);
      int before_count[string];
      int unsigned arrivals;
      int unsigned changed;
      int unsigned errors;
      changed = 0;
      errors  = 0;
      if (host) begin
        foreach (host_before[index]) begin
          int unsigned way;
          int unsigned row;
          way = index / HOST_ROWS;
          row = index % HOST_ROWS;
          for (int s = 0; s < 2; s++) begin
            host_slot_t old;
            host_slot_t now;
            old = host_before[index][s];
            now = host_shadow[way][row][s];
            if (old == now) begin
              continue;
            end
            changed++;
            if (old.valid) begin
              before_count[$sformatf("%h", old)]++;
            end
            if (!now.valid || host_bucket({now.vrf, now.addr}, way) != row) begin
              errors++;
            end else begin
              before_count[$sformatf("%h", now)]--;
            end
          end
        end
      end else begin
        foreach (acl_before[index]) begin
          int unsigned bank;
          int unsigned row;
          int unsigned way;
          acl_row_t old_rows[2];
          acl_row_t new_rows[2];
          bank = index / ACL_ROWS;
          row  = index % ACL_ROWS;
          way  = bank % 2;
          if (bank != 2 * tuple + way) begin
            continue;
          end
          acl_before_rows(tuple, wide, way, row, old_rows);
          acl_shadow_rows(tuple, wide, way, row, new_rows);
          for (int s = 0; s < 2; s++) begin
            acl_rule_t now;
            if (old_rows[0][s] == new_rows[0][s] && old_rows[1][s] == new_rows[1][s]) begin
              continue;
            end
            changed++;
            if (acl_slot_used(old_rows, s)) begin
              before_count[$sformatf("%h", acl_slot_rule(old_rows, s, wide))]++;
            end
            now = acl_slot_rule(new_rows, s, wide);
            if (!new_rows[0][s].valid || (wide && !new_rows[1][s].valid) || acl_bucket(
                    now.key, way
                ) != row) begin
              errors++;
            end else begin
              before_count[$sformatf("%h", now)]--;
            end
          end
        end
      end
      // Every entry that left a slot arrived in another, and exactly one entry is new
      arrivals = 0;
      foreach (before_count[name]) begin
        if (before_count[name] == -1) begin
          arrivals++;
        end else if (before_count[name] != 0) begin
          errors++;
        end
      end
      errors += (arrivals == 1) ? 0 : 1;
      check(errors == 0 && changed == moves + 1, $sformatf(
            "%s: %0d moves rewrote %0d slots, %0d misplaced or lost", what, moves, changed, errors
            ));
    endfunction

    function void count_moves(input int unsigned moves);
      move_inserts += (moves > 0) ? 1 : 0;
      moves_total += moves;
      moves_max = (moves > moves_max) ? moves : moves_max;
    endfunction

    // Scoring
    function void check(input bit condition, input string what);
      if (condition) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL at cycle %0d: %s", vif.cycle, what);
        if (failed >= ERROR_LIMIT) begin
          stop($sformatf("%0d failures", failed));
        end
      end
    endfunction

    // End the run with its summary, failing
    function void stop(input string why);
      $display("stopped at cycle %0d: %s", vif.cycle, why);
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "aupd unit: %s", why);
    endfunction

    // End a run that hangs: no command completes for STALL_LIMIT cycles, or the run outlasts
    // its cycle budget
    task watchdog(input longint unsigned limit);
      longint unsigned last_done;
      last_done = vif.cycle;
      forever begin
        @(negedge vif.clk);
        if (vif.cmd_done || !vif.rst_n) begin
          last_done = vif.cycle;
        end
        if (vif.cycle - last_done > STALL_LIMIT) begin
          failed++;
          stop($sformatf("cycle watchdog, no completion for %0d cycles", STALL_LIMIT));
        end
        if (vif.cycle > limit) begin
          failed++;
          stop($sformatf("cycle watchdog, no end after %0d cycles", limit));
        end
      end
    endtask

    // Run one command and wait for its completion
    task send(input cmd_t command, output status_e status, output logic [DETAIL_W-1:0] detail);
      int unsigned publishes;
      longint unsigned waited;
      // A publish pulse can come with a completion, before the counter takes it
      publishes = vif.publish_count + (vif.publish ? 1 : 0);
      @(negedge vif.clk);
      vif.cmd = command;
      vif.cmd_valid = 1'b1;
      while (!vif.cmd_ready) begin
        @(negedge vif.clk);
      end
      @(negedge vif.clk);
      vif.cmd_valid = 1'b0;
      waited = 0;
      while (!vif.cmd_done && waited < COMMAND_TIMEOUT) begin
        @(negedge vif.clk);
        waited++;
      end
      check(vif.cmd_done, $sformatf("%s completes", command.opcode.name()));
      status = vif.status;
      detail = vif.detail;
      publishes = vif.publish_count + (vif.publish ? 1 : 0) - publishes;
      check(publishes == ((status == ST_OK) ? 1 : 0), $sformatf(
            "%s %s publishes %0d times", command.opcode.name(), status.name(), publishes));
      if (command.opcode == OP_TUPLE_MASK && status == ST_OK) begin
        check(vif.cycle - vif.publish_cycle > ACL_DRAIN,
              "tuple mask write drains before completion");
      end
    endtask

    task expect_status(input cmd_t command, input status_e expected, input string what);
      status_e status;
      logic [DETAIL_W-1:0] detail;
      send(command, status, detail);
      check(status == expected, $sformatf(
            "%s: got %s, expected %s", what, status.name(), expected.name()));
    endtask

    // Read every ACL bank back through the lookup port
    task read_acl_image();
      int unsigned pending[$];
      longint unsigned pending_due[$];
      longint unsigned tick;
      int unsigned row;
      row  = 0;
      tick = 0;
      while (row < ACL_ROWS || pending.size() > 0) begin
        @(negedge vif.clk);
        tick++;
        if (pending.size() > 0 && pending_due[0] == tick) begin
          for (int b = 0; b < ACL_BANKS; b++) begin
            acl_image[b][pending[0]] = vif.acl_rdata[b];
          end
          void'(pending.pop_front());
          void'(pending_due.pop_front());
        end
        if (row < ACL_ROWS && vif.phase != TABLE_PHASE) begin
          vif.peek_acl_en = 1'b1;
          vif.peek_acl_addr = {2{ACL_INDEX_W'(row)}};
          pending.push_back(row);
          pending_due.push_back(tick + LAT_ACL);
          row++;
        end else begin
          vif.peek_acl_en = 1'b0;
        end
      end
    endtask

    // Read one host row of both ways
    task read_host_rows(input int unsigned row, output host_row_t rows[HOST_WAYS]);
      @(negedge vif.clk);
      while (vif.phase == TABLE_PHASE) begin
        @(negedge vif.clk);
      end
      vif.peek_host_en   = 1'b1;
      vif.peek_host_addr = {2{HOST_INDEX_W'(row)}};
      @(negedge vif.clk);
      vif.peek_host_en = 1'b0;
      repeat (LAT_HOST - 1) @(negedge vif.clk);
      for (int w = 0; w < HOST_WAYS; w++) begin
        rows[w] = vif.host_rdata[w];
      end
    endtask

    // Compare the tables and the stash with the model
    task check_acl_tables(input string what);
      int unsigned errors;
      int unsigned seen;
      int unsigned stash_valid;
      errors = 0;
      seen   = 0;
      read_acl_image();
      for (int b = 0; b < ACL_BANKS; b++) begin
        for (int row = 0; row < ACL_ROWS; row++) begin
          if (acl_image[b][row] != acl_shadow[b][row]) begin
            errors++;
            $display("  bank %0d row %0d differs from the writes seen", b, row);
          end
        end
      end
      foreach (model.rules[entry]) begin
        model.rules[entry] = 0;
      end
      for (int t = 0; t < ACL_TUPLES; t++) begin
        bit wide;
        if (model.claimed(t)) begin
          continue;
        end
        wide = model.wide(t);
        for (int w = 0; w < ACL_WAYS; w++) begin
          for (int row = 0; row < ACL_ROWS; row++) begin
            for (int s = 0; s < ACL_SLOTS; s++) begin
              acl_slot_t low;
              acl_slot_t high;
              acl_rule_t rule;
              low  = acl_image[2*t+w][row][s];
              high = wide ? acl_image[2*t+2+w][row][s] : '0;
              if (!low.valid && !high.valid) begin
                continue;
              end
              seen++;
              rule = wide ? unpack_v6_rule(high.payload, low.payload) : unpack_v4_rule(low.payload);
              if (wide && !(low.valid && high.valid)) begin
                errors++;
                $display("  tuple %0d way %0d row %0d slot %0d: half an IPv6 rule", t, w, row, s);
              end else if (!model.rules.exists({TUPLE_W'(t), rule})) begin
                errors++;
                $display("  tuple %0d way %0d row %0d slot %0d: unexpected rule %0d", t, w, row, s,
                         rule.rule_id);
              end else begin
                model.rules[{TUPLE_W'(t), rule}]++;
                if (acl_bucket(rule.key, w) != row) begin
                  errors++;
                  $display("  rule %0d in row %0d of way %0d, bucket is %0d", rule.rule_id, row, w,
                           acl_bucket(rule.key, w));
                end
              end
            end
          end
        end
      end
      // Compare every bucket slot with the model's placement
      for (int t = 0; t < ACL_TUPLES; t++) begin
        if (model.claimed(t)) begin
          continue;
        end
        for (int w = 0; w < ACL_WAYS; w++) begin
          for (int row = 0; row < ACL_ROWS; row++) begin
            acl_row_t rows[2];
            rows[0] = acl_image[2*t+w][row];
            rows[1] = model.wide(t) ? acl_image[2*t+2+w][row] : '0;
            for (int s = 0; s < ACL_SLOTS; s++) begin
              bit used;
              used = acl_slot_used(rows, s);
              if (used != model.slot_used[t][w][row][s] || (used && acl_slot_rule(
                      rows, s, model.wide(t)
                  ) != model.slot_rule[t][w][row][s])) begin
                errors++;
                $display("  tuple %0d way %0d row %0d slot %0d differs from the model's placement",
                         t, w, row, s);
              end
            end
          end
        end
      end
      stash_valid = 0;
      for (int i = 0; i < STASH_ENTRIES; i++) begin
        if (!vif.stash[i].valid) begin
          continue;
        end
        stash_valid++;
        if (!model.rules.exists({vif.stash[i].tuple, vif.stash[i].rule})) begin
          errors++;
          $display("  stash %0d: unexpected rule %0d", i, vif.stash[i].rule.rule_id);
        end else begin
          model.rules[{vif.stash[i].tuple, vif.stash[i].rule}]++;
        end
        if (vif.stash[i].mask != vif.tuples[vif.stash[i].tuple].mask) begin
          errors++;
          $display("  stash %0d: mask copy differs from the mask of tuple %0d", i,
                   vif.stash[i].tuple);
        end
        for (int w = 0; w < ACL_WAYS; w++) begin
          if (vif.stash[i].bucket[w] != ACL_INDEX_W'(acl_bucket(vif.stash[i].rule.key, w))) begin
            errors++;
            $display("  stash %0d: wrong bucket for way %0d", i, w);
          end
        end
      end
      foreach (model.rules[entry]) begin
        if (model.rules[entry] != 1) begin
          errors++;
          $display("  rule %0d of tuple %0d found %0d times",
                   entry[RULE_ID_W+PRIO_W+ACTION_W-1-:RULE_ID_W], entry[ACL_RULE_W+:TUPLE_W],
                   model.rules[entry]);
        end
      end
      check(errors == 0, $sformatf(
            "%s: tables match the model (%0d rules)", what, model.total_rules()));
      check(32'(vif.stash_used) == stash_valid, $sformatf(
            "%s: stash_used %0d, expected %0d", what, vif.stash_used, stash_valid));
    endtask

    // Predict an ACL insert and place it in the model's tables
    function status_e predict_insert(input int unsigned tuple, input family_e family,
                                     input acl_rule_t rule, output bit to_stash,
                                     output slot_ref_t written[$]);
      int unsigned stash_free;
      to_stash = 1'b0;
      written.delete();
      if (model.rule_refused(tuple, family)) begin
        return ST_BAD_TUPLE;
      end
      if (model.has_rule(tuple, rule)) begin
        return ST_EXISTS;
      end
      if (model.place_rule(tuple, rule, written)) begin
        return ST_OK;
      end
      stash_free = 0;
      for (int i = 0; i < STASH_ENTRIES; i++) begin
        stash_free += vif.stash[i].valid ? 0 : 1;
      end
      if (stash_free > 0) begin
        to_stash = 1'b1;
        return ST_OK;
      end
      return ST_TABLE_FULL;
    endfunction

    // Command builders
    function cmd_t mask_command(input int unsigned tuple, input bit enable, input family_e family,
                                input acl_key_t mask);
      cmd_t command;
      command = '0;
      command.opcode = OP_TUPLE_MASK;
      command.tag = 8'($urandom);
      command.tuple = TUPLE_W'(tuple);
      command.enable = enable;
      command.family = family;
      command.mask = mask;
      return command;
    endfunction

    function cmd_t rule_command(input opcode_e opcode, input int unsigned tuple,
                                input family_e family, input acl_rule_t rule);
      cmd_t command;
      command = '0;
      command.opcode = opcode;
      command.tag = 8'($urandom);
      command.tuple = TUPLE_W'(tuple);
      command.family = family;
      command.rule = rule;
      return command;
    endfunction

    function cmd_t host_command(input opcode_e opcode, input host_key_t key,
                                input logic [NEXT_HOP_W-1:0] next_hop);
      cmd_t command;
      command = '0;
      command.opcode = opcode;
      command.tag = 8'($urandom);
      command.family = FAMILY_V6;
      command.length = PREFIX_LEN_W'(ADDR_W);
      command.vrf = key[ADDR_W+:VRF_W];
      command.addr = key[ADDR_W-1:0];
      command.next_hop = next_hop;
      return command;
    endfunction

    function logic [ADDR_W-1:0] random_address();
      return {$urandom, $urandom, $urandom, $urandom};
    endfunction

    function range_ref_t random_range();
      return '{valid: 1'($urandom), index: RANGE_INDEX_W'($urandom)};
    endfunction

    function acl_rule_t random_rule();
      acl_rule_t rule;
      rule.key.vrf = VRF_W'($urandom);
      rule.key.src = random_address();
      rule.key.dst = random_address();
      rule.key.proto = PROTO_W'($urandom);
      rule.key.sport = PORT_W'($urandom);
      rule.key.dport = PORT_W'($urandom);
      rule.key.dscp = DSCP_W'($urandom);
      rule.range0 = random_range();
      rule.range1 = random_range();
      rule.rule_id = RULE_ID_W'($urandom);
      rule.prio = PRIO_W'($urandom);
      rule.action = ACTION_W'($urandom);
      return rule;
    endfunction

    // Insert one ACL rule and check the outcome against the model
    task insert_rule(input int unsigned tuple, input family_e family, input acl_rule_t rule,
                     output status_e status);
      status_e expected;
      bit to_stash;
      logic [DETAIL_W-1:0] detail;
      acl_rule_t stored;
      slot_ref_t written[$];
      stash_entry_t [STASH_ENTRIES-1:0] stash_before;
      int unsigned moves;
      bit wide;
      stored = model.masked(tuple, family, rule);
      expected = predict_insert(tuple, family, stored, to_stash, written);
      wide = (family == FAMILY_V6);
      stash_before = vif.stash;
      start_record();
      watch_stop = 1'b0;
      fork
        begin
          send(rule_command(OP_ACL_INSERT, tuple, family, rule), status, detail);
          watch_stop = 1'b1;
        end
        watch_moves(1'b0, tuple, wide);
      join
      moves = detail[DETAIL_MOVES_LSB+:DETAIL_MOVES_W];
      check(status == expected, $sformatf(
            "ACL insert rule %0d tuple %0d: got %s, expected %s",
            rule.rule_id,
            tuple,
            status.name(),
            expected.name()
            ));
      check(detail[DETAIL_STASH] == to_stash, $sformatf(
            "ACL insert rule %0d: stash detail %0b", rule.rule_id, detail[DETAIL_STASH]));
      if (status == ST_OK && !to_stash) begin
        check(
            moves + 1 == written.size(), $sformatf(
            "ACL insert rule %0d: %0d moves, expected %0d", rule.rule_id, moves, written.size() - 1
            ));
        check_moves(1'b0, tuple, wide, moves, $sformatf("ACL insert rule %0d", rule.rule_id));
        count_moves(moves);
      end else begin
        check(moves == 0 && table_writes == 0, $sformatf(
              "ACL insert rule %0d %s: %0d moves, %0d table writes",
              rule.rule_id,
              status.name(),
              moves,
              table_writes
              ));
      end
      if (status != ST_OK) begin
        check(vif.stash == stash_before, $sformatf(
              "ACL insert rule %0d %s leaves the stash unchanged", rule.rule_id, status.name()));
      end
      if (status == ST_OK) begin
        model.add_rule(tuple, stored);
      end
      compare_placement(tuple, written, $sformatf("ACL insert rule %0d", rule.rule_id));
    endtask

    // Compare the model's slots of one bucket with the rows seen on the update ports, and take
    // the rows seen when they differ, so that one wrong placement is reported once
    function int unsigned compare_bucket(input int unsigned tuple, input int unsigned way,
                                         input int unsigned row);
      acl_row_t rows[2];
      int unsigned errors;
      bit wide;
      wide = model.wide(tuple);
      acl_shadow_rows(tuple, wide, way, row, rows);
      errors = 0;
      for (int s = 0; s < ACL_SLOTS; s++) begin
        bit used;
        used = acl_slot_used(rows, s);
        if (used != model.slot_used[tuple][way][row][s] || (used && acl_slot_rule(
                rows, s, wide
            ) != model.slot_rule[tuple][way][row][s])) begin
          errors++;
          $display("  tuple %0d way %0d row %0d slot %0d: %s, the model expects %s", tuple, way,
                   row, s, used ? $sformatf("rule %0d", acl_slot_rule(rows, s, wide).rule_id)
                   : "free", model.slot_used[tuple][way][row][s] ? $sformatf
                   ("rule %0d", model.slot_rule[tuple][way][row][s].rule_id) : "free");
        end
      end
      if (errors != 0) begin
        follow_bucket(tuple, way, row);
      end
      return errors;
    endfunction

    // Copy one bucket from the rows seen on the update ports into the model
    function void follow_bucket(input int unsigned tuple, input int unsigned way,
                                input int unsigned row);
      acl_row_t rows[2];
      bit wide;
      wide = model.wide(tuple);
      acl_shadow_rows(tuple, wide, way, row, rows);
      for (int s = 0; s < ACL_SLOTS; s++) begin
        model.slot_used[tuple][way][row][s] = acl_slot_used(rows, s);
        model.slot_rule[tuple][way][row][s] = acl_slot_rule(rows, s, wide);
      end
    endfunction

    // Tuple whose table holds a bank, the even tuple for both halves of an IPv6 tuple
    function int unsigned bank_tuple(input int unsigned bank);
      return model.claimed(bank / 2) ? bank / 2 - 1 : bank / 2;
    endfunction

    // Check an insert's placement: every slot the model wrote and every row the block wrote
    function void compare_placement(input int unsigned tuple, input slot_ref_t written[$],
                                    input string what);
      int unsigned errors;
      errors = 0;
      foreach (written[i]) begin
        errors += compare_bucket(tuple, written[i].way, written[i].row);
      end
      foreach (acl_before[index]) begin
        int unsigned bank;
        bank = index / ACL_ROWS;
        errors += compare_bucket(bank_tuple(bank), bank % 2, index % ACL_ROWS);
      end
      v6_differences += (errors != 0 && model.wide(tuple)) ? 1 : 0;
      check(errors == 0, $sformatf("%s: slots as the model placed them", what));
    endfunction

    // Find where a stored rule sits and whether its removal lets a stash entry move in
    function int unsigned expected_release(input int unsigned tuple, input acl_rule_t rule);
      bit wide;
      wide = model.wide(tuple);
      for (int w = 0; w < ACL_WAYS; w++) begin
        int unsigned row;
        row = acl_bucket(rule.key, w);
        for (int s = 0; s < ACL_SLOTS; s++) begin
          acl_slot_t low;
          acl_slot_t high;
          acl_rule_t stored;
          low = acl_image[2*tuple+w][row][s];
          high = acl_image[2*tuple+2*wide+w][row][s];
          stored = wide ? unpack_v6_rule(high.payload, low.payload) : unpack_v4_rule(low.payload);
          if (low.valid && identity_of(
                  TUPLE_W'(tuple), stored
              ) == identity_of(
                  TUPLE_W'(tuple), rule
              )) begin
            for (int i = 0; i < STASH_ENTRIES; i++) begin
              if (vif.stash[i].valid && vif.stash[i].tuple == TUPLE_W'(tuple) &&
                  vif.stash[i].bucket[w] == ACL_INDEX_W'(row)) begin
                return 1;
              end
            end
            return 0;
          end
        end
      end
      return 1;
    endfunction

    function bit stash_holds(input int unsigned tuple, input acl_rule_t rule);
      for (int i = 0; i < STASH_ENTRIES; i++) begin
        if (vif.stash[i].valid && vif.stash[i].tuple == TUPLE_W'(tuple) && identity_of(
                TUPLE_W'(tuple), vif.stash[i].rule
            ) == identity_of(
                TUPLE_W'(tuple), rule
            )) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function int unsigned stash_count();
      int unsigned count;
      count = 0;
      for (int i = 0; i < STASH_ENTRIES; i++) begin
        count += vif.stash[i].valid ? 1 : 0;
      end
      return count;
    endfunction

    // Delete one ACL rule and check the outcome, including the stash refill
    task delete_rule(input int unsigned tuple, input family_e family, input acl_rule_t rule,
                     output status_e status);
      status_e expected;
      acl_rule_t target;
      logic [DETAIL_W-1:0] detail;
      int unsigned stash_before;
      int unsigned release_count;
      read_acl_image();
      target = model.masked(tuple, family, rule);
      release_count = 0;
      if (model.rule_refused(tuple, family)) begin
        expected = ST_BAD_TUPLE;
      end else if (!model.has_rule(tuple, target)) begin
        expected = ST_NOT_FOUND;
      end else begin
        expected = ST_OK;
        release_count = expected_release(tuple, target);
        refills += (release_count != 0 && !stash_holds(tuple, target)) ? 1 : 0;
      end
      stash_before = stash_count();
      start_record();
      send(rule_command(OP_ACL_DELETE, tuple, family, rule), status, detail);
      foreach (acl_before[index]) begin
        follow_bucket(bank_tuple(index / ACL_ROWS), (index / ACL_ROWS) % 2, index % ACL_ROWS);
      end
      check(status == expected, $sformatf(
            "ACL delete tuple %0d: got %s, expected %s", tuple, status.name(), expected.name()));
      if (status == ST_OK) begin
        model.remove_rule(tuple, target);
      end
      check(stash_count() + release_count == stash_before, $sformatf(
            "ACL delete releases %0d stash entries, expected %0d",
            stash_before - stash_count(),
            release_count
            ));
    endtask

    task write_mask(input int unsigned tuple, input bit enable, input family_e family,
                    input acl_key_t mask, input string what);
      status_e expected;
      expected = model.mask_status(tuple, enable, family);
      expect_status(mask_command(tuple, enable, family, mask), expected, what);
      if (expected == ST_OK) begin
        model.apply_mask(tuple, enable, family, mask);
      end
      check(vif.tuples[tuple] == model.tuples[tuple], $sformatf(
            "%s: tuple %0d configuration", what, tuple));
    endtask

    // Run one host route command and check both candidate rows
    task host_update(input opcode_e opcode, input host_key_t key,
                     input logic [NEXT_HOP_W-1:0] next_hop, output status_e status);
      host_row_t old_rows[HOST_WAYS][HOST_WAYS];
      host_row_t new_rows[HOST_WAYS][HOST_WAYS];
      int unsigned bucket[HOST_WAYS];
      int unsigned free_slots;
      int unsigned copies;
      int unsigned changed;
      int unsigned expected_changes;
      bit present;
      bit wrong_next_hop;
      status_e expected;
      logic [DETAIL_W-1:0] detail;
      search_result_t search;
      int unsigned moves;
      free_slots = 0;
      for (int w = 0; w < HOST_WAYS; w++) begin
        bucket[w] = host_bucket(key, w);
        read_host_rows(bucket[w], old_rows[w]);
        for (int s = 0; s < HOST_SLOTS; s++) begin
          free_slots += old_rows[w][w][s].valid ? 0 : 1;
        end
      end

      // Predict the status and the number of slots that change
      present = model.hosts.exists(key);
      expected_changes = 0;
      search.found = 1'b0;
      search.root_free = 1'b0;
      if (opcode == OP_HOST_INSERT) begin
        if (!present) begin
          host_search(bucket[0], bucket[1], search);
          check(search.root_free == (free_slots > 0), "host shadow agrees with the read-back");
        end
        expected = present ? ST_EXISTS : (search.found ? ST_OK : ST_TABLE_FULL);
        expected_changes = (expected == ST_OK) ? 1 : 0;
      end else begin
        expected = present ? ST_OK : ST_NOT_FOUND;
        if (present) begin
          expected_changes = (opcode == OP_HOST_DELETE || model.hosts[key] != next_hop) ? 1 : 0;
        end
      end

      start_record();
      watch_stop = 1'b0;
      fork
        begin
          send(host_command(opcode, key, next_hop), status, detail);
          watch_stop = 1'b1;
        end
        watch_moves(1'b1, 0, 1'b0);
      join
      moves = detail[DETAIL_MOVES_LSB+:DETAIL_MOVES_W];
      check(status == expected, $sformatf(
            "%s: got %s, expected %s", opcode.name(), status.name(), expected.name()));
      if (opcode == OP_HOST_INSERT && status == ST_OK) begin
        check(moves == search.min_depth, $sformatf(
              "host insert: %0d moves, expected %0d", moves, search.min_depth));
        check_moves(1'b1, 0, 1'b0, moves, "host insert");
        count_moves(moves);
      end else begin
        check(moves == 0, $sformatf("%s %s reports %0d moves", opcode.name(), status.name(), moves
              ));
      end
      if (status != ST_OK) begin
        check(table_writes == 0, $sformatf("%s %s writes no table", opcode.name(), status.name()));
      end
      if (status == ST_OK) begin
        if (opcode == OP_HOST_DELETE) begin
          model.hosts.delete(key);
        end else begin
          model.hosts[key] = next_hop;
        end
      end

      copies = 0;
      changed = 0;
      wrong_next_hop = 1'b0;
      for (int w = 0; w < HOST_WAYS; w++) begin
        read_host_rows(bucket[w], new_rows[w]);
        for (int s = 0; s < HOST_SLOTS; s++) begin
          host_slot_t now;
          now = new_rows[w][w][s];
          changed += (now != old_rows[w][w][s]) ? 1 : 0;
          if (now.valid && {now.vrf, now.addr} == key) begin
            copies++;
            wrong_next_hop |= !model.hosts.exists(key) || (now.next_hop != model.hosts[key]);
          end
        end
      end
      check(copies == (model.hosts.exists(key) ? 1 : 0) && !wrong_next_hop, $sformatf(
            "%s: route stored %0d times", opcode.name(), copies));
      check(changed == expected_changes, $sformatf("%s changed %0d slots", opcode.name(), changed));
    endtask

    // Compare every host row with the model
    task check_host_table(input string what);
      int unsigned errors;
      int unsigned seen;
      errors = 0;
      seen   = 0;
      for (int row = 0; row < HOST_ROWS; row++) begin
        host_row_t rows[HOST_WAYS];
        read_host_rows(row, rows);
        for (int w = 0; w < HOST_WAYS; w++) begin
          for (int s = 0; s < HOST_SLOTS; s++) begin
            host_slot_t entry;
            host_key_t  key;
            entry = rows[w][s];
            key   = {entry.vrf, entry.addr};
            if (!entry.valid) begin
              continue;
            end
            seen++;
            if (!model.hosts.exists(
                    key
                ) || model.hosts[key] != entry.next_hop || host_bucket(
                    key, w
                ) != row) begin
              errors++;
              $display("  host way %0d row %0d slot %0d holds an unexpected route", w, row, s);
            end
          end
        end
      end
      check(errors == 0 && seen == model.hosts.num(), $sformatf(
            "%s: host table holds %0d routes, model %0d", what, seen, model.hosts.num()));
    endtask

    // Reset the block and wait for the sweep
    task apply_reset(input int unsigned cycles);
      vif.rst_n = 1'b0;
      repeat (cycles) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      model.clear();
      clear_shadow();
    endtask

    task wait_sweep();
      while (vif.sweep) begin
        @(negedge vif.clk);
      end
    endtask

    // Directed and random tests
    task test_tuple_masks();
      acl_key_t full;
      $display("[%0d] tuple masks and pairing", vif.cycle);
      full = '1;
      write_mask(1, 1'b1, FAMILY_V6, full, "IPv6 mask on an odd tuple");
      write_mask(0, 1'b1, FAMILY_V4, full, "IPv4 mask on tuple 0");
      write_mask(1, 1'b1, FAMILY_V4, full, "IPv4 mask on tuple 1");
      write_mask(0, 1'b1, FAMILY_V6, full, "IPv6 mask on tuple 0 with tuple 1 configured");
      write_mask(1, 1'b0, FAMILY_V4, full, "remove tuple 1");
      write_mask(0, 1'b1, FAMILY_V6, full, "IPv6 mask on tuple 0");
      write_mask(1, 1'b1, FAMILY_V4, full, "mask on claimed tuple 1");
      write_mask(1, 1'b0, FAMILY_V4, full, "removal of claimed tuple 1");
      write_mask(2, 1'b1, FAMILY_V4, prefix_mask(0, 24, 1'b1) | field_mask(1'b1, 1'b1, 1'b1, 1'b0),
                 "IPv4 mask on tuple 2");
      write_mask(3, 1'b1, FAMILY_V4, prefix_mask(16, 16, 1'b1), "IPv4 mask on tuple 3");
      write_mask(4, 1'b1, FAMILY_V6, prefix_mask(0, 64, 1'b0) | field_mask(1'b1, 1'b0, 1'b0, 1'b0),
                 "IPv6 mask on tuple 4");
      write_mask(6, 1'b1, FAMILY_V4, full, "IPv4 mask on tuple 6");
      write_mask(7, 1'b1, FAMILY_V4, field_mask(1'b0, 1'b1, 1'b0, 1'b1), "IPv4 mask on tuple 7");
    endtask

    task test_range_writes();
      cmd_t command;
      $display("[%0d] range checker writes", vif.cycle);
      for (int i = 0; i < 8; i++) begin
        command = '0;
        command.opcode = OP_RANGE_WRITE;
        command.range_index = RANGE_INDEX_W'($urandom);
        command.range = '{
            field: range_field_e'($urandom),
            low: PORT_W'($urandom),
            high: PORT_W'($urandom)
        };
        expect_status(command, ST_OK, "range checker write");
        check(vif.ranges[command.range_index] == command.range, "range checker value");
      end
    endtask

    task test_rule_refusals();
      $display("[%0d] ACL insert refusals", vif.cycle);
      expect_status(rule_command(OP_ACL_INSERT, 5, FAMILY_V4, random_rule()), ST_BAD_TUPLE,
                    "insert into unconfigured tuple 5");
      expect_status(rule_command(OP_ACL_INSERT, 1, FAMILY_V6, random_rule()), ST_BAD_TUPLE,
                    "insert into claimed tuple 1");
      expect_status(rule_command(OP_ACL_INSERT, 2, FAMILY_V6, random_rule()), ST_BAD_TUPLE,
                    "IPv6 insert into IPv4 tuple 2");
      expect_status(rule_command(OP_ACL_INSERT, 4, FAMILY_V4, random_rule()), ST_BAD_TUPLE,
                    "IPv4 insert into IPv6 tuple 4");
      check_acl_tables("after refusals");
    endtask

    task test_random_rules();
      int unsigned tuples_v4[4] = '{2, 3, 6, 7};
      int unsigned tuples_v6[2] = '{0, 4};
      int unsigned outcome[status_e];
      logic [ACL_TUPLES-1:0] stale;
      $display("[%0d] %0d random ACL inserts", vif.cycle, RANDOM_ACL_INSERTS);
      stale = '0;
      for (int n = 0; n < RANDOM_ACL_INSERTS; n++) begin
        int unsigned tuple;
        family_e family;
        acl_rule_t rule;
        status_e status;
        if ($urandom_range(3) == 0) begin
          tuple  = tuples_v6[$urandom_range(1)];
          family = FAMILY_V6;
        end else begin
          tuple  = tuples_v4[$urandom_range(3)];
          family = FAMILY_V4;
        end
        rule = random_rule();
        // Repeat a stored identity now and then, with new fields outside it
        if ($urandom_range(4) == 0 && model.total_rules() > 0) begin
          stored_t pick;
          int unsigned skip;
          skip = $urandom_range(model.total_rules() - 1);
          void'(model.rules.first(pick));
          repeat (skip) void'(model.rules.next(pick));
          tuple = pick[ACL_RULE_W+:TUPLE_W];
          family = model.tuples[tuple].family;
          rule.key = (rule.key & ~model.tuples[tuple].mask) | acl_key_t'(pick[ACL_RULE_W-1-:ACL_KEY_W]);
          rule.range0 = pick[ACL_RULE_W-ACL_KEY_W-1-:RANGE_REF_W];
          rule.range1 = pick[ACL_RULE_W-ACL_KEY_W-RANGE_REF_W-1-:RANGE_REF_W];
          if (family == FAMILY_V4) begin
            rule.key.src[ADDR_W-1:V4_ADDR_W] = '1;
          end
        end
        // Read the tables back before reusing a tuple, so other tuples may follow back to back
        if (stale[tuple]) begin
          check_acl_tables($sformatf("before random insert %0d", n));
          stale = '0;
        end
        insert_rule(tuple, family, rule, status);
        outcome[status]++;
        stale[tuple] = 1'b1;
        if (n % 100 == 99) begin
          $display("[%0d] %0d inserts, %0d rules, stash %0d", vif.cycle, n + 1,
                   model.total_rules(), vif.stash_used);
        end
      end
      check_acl_tables("after random inserts");
      foreach (outcome[status]) begin
        $display("  %s: %0d", status.name(), outcome[status]);
      end
    endtask

    task test_stash_spill();
      acl_rule_t rule;
      acl_rule_t first_variant;
      acl_rule_t last_variant;
      status_e status;
      int unsigned stored;
      logic [STASH_COUNT_W-1:0] stash_at_start;
      $display("[%0d] stash spill and table full on one key", vif.cycle);
      stash_at_start = vif.stash_used;
      rule = random_rule();
      stored = 0;
      status = ST_OK;
      // Rules that differ only in range references share both buckets
      for (int variant = 0; variant < 4 * 128 && status != ST_TABLE_FULL; variant++) begin
        rule.range0  = '{valid: 1'b1, index: RANGE_INDEX_W'(variant)};
        rule.range1  = '{valid: 1'(variant / 64), index: RANGE_INDEX_W'(variant / 128)};
        rule.rule_id = RULE_ID_W'($urandom);
        insert_rule(3, FAMILY_V4, rule, status);
        if (status == ST_OK) begin
          first_variant = (stored == 0) ? rule : first_variant;
          last_variant  = rule;
          stored++;
        end
        // Once the bucket pair is full, send the stash inserts back to back
        if (vif.stash_used == stash_at_start || variant % 16 == 0) begin
          check_acl_tables($sformatf("spill variant %0d", variant));
        end
      end
      check(status == ST_TABLE_FULL, "a full stash ends in TABLE_FULL");
      check(32'(vif.stash_used) == STASH_ENTRIES, "stash is full");
      $display("[%0d] %0d variants stored before TABLE_FULL", vif.cycle, stored);

      rule = first_variant;
      rule.action = ACTION_W'($urandom);
      insert_rule(3, FAMILY_V4, rule, status);
      check(status == ST_EXISTS, "variant in the table is found again");
      rule = last_variant;
      rule.prio = PRIO_W'($urandom);
      insert_rule(3, FAMILY_V4, rule, status);
      check(status == ST_EXISTS, "variant in the stash is found again");
      spill_first = first_variant;
      spill_last  = last_variant;
      check_acl_tables("after stash full");

      $display("[%0d] busy tuples", vif.cycle);
      write_mask(3, 1'b1, FAMILY_V4, '1, "mask write on tuple 3 with rules");
      write_mask(3, 1'b0, FAMILY_V4, '1, "removal of tuple 3 with rules");
      write_mask(2, 1'b1, FAMILY_V6, '1, "IPv6 mask on tuple 2 with rules in 2 and 3");
      write_mask(5, 1'b1, FAMILY_V4, '1, "mask on claimed tuple 5");
    endtask

    task test_colliding_keys();
      logic [ACL_KEY_W-1:0] differences[$];
      acl_key_t allowed;
      acl_rule_t base;
      status_e status;
      $display("[%0d] distinct IPv6 keys in one bucket pair", vif.cycle);
      // Tuple 0 is a full IPv6 mask, so any key bit may differ
      allowed = '1;
      kernel_vectors(1'b1, allowed, 2'b11, 6, differences);
      check(differences.size() == 6, "six ACL hash kernel vectors");
      base = random_rule();
      for (int i = 0; i <= 6; i++) begin
        acl_rule_t rule;
        rule = base;
        rule.rule_id = RULE_ID_W'($urandom);
        if (i > 0) begin
          rule.key = base.key ^ acl_key_t'(differences[i-1]);
        end
        insert_rule(0, FAMILY_V6, rule, status);
        check_acl_tables($sformatf("IPv6 collision %0d", i));
      end
    endtask

    task test_random_hosts();
      int unsigned outcome[status_e];
      host_key_t keys[$];
      $display("[%0d] %0d random host inserts", vif.cycle, RANDOM_HOST_INSERTS);
      for (int n = 0; n < RANDOM_HOST_INSERTS; n++) begin
        host_key_t key;
        status_e   status;
        key = {VRF_W'($urandom), random_address()};
        if ($urandom_range(4) == 0 && keys.size() > 0) begin
          key = keys[$urandom_range(keys.size()-1)];
        end
        host_update(OP_HOST_INSERT, key, NEXT_HOP_W'($urandom), status);
        if (status == ST_OK) begin
          keys.push_back(key);
        end
        outcome[status]++;
      end
      foreach (outcome[status]) begin
        $display("  %s: %0d", status.name(), outcome[status]);
      end
    endtask

    task test_host_full();
      logic [ACL_KEY_W-1:0] differences[$];
      host_key_t base;
      status_e status;
      $display("[%0d] host bucket pair filled to TABLE_FULL", vif.cycle);
      kernel_vectors(1'b0, ACL_KEY_W'({HOST_HASH_IN_W{1'b1}}), 2'b11, 5, differences);
      check(differences.size() == 5, "five host hash kernel vectors");
      base = {VRF_W'($urandom), random_address()};
      colliding_hosts.delete();
      for (int i = 0; i <= 5; i++) begin
        host_key_t key;
        key = base ^ ((i > 0) ? host_key_t'(differences[i-1]) : '0);
        colliding_hosts.push_back(key);
        host_update(OP_HOST_INSERT, key, NEXT_HOP_W'($urandom), status);
      end
      check(status == ST_TABLE_FULL, "sixth route on a full bucket pair gets TABLE_FULL");
      host_update(OP_HOST_INSERT, base ^ host_key_t'(differences[0]), NEXT_HOP_W'($urandom),
                  status);
      check(status == ST_EXISTS, "stored colliding route is found again");
    endtask

    // Pick a stored rule at random and scramble the key bits outside its mask
    function void pick_rule(output int unsigned tuple, output family_e family,
                            output acl_rule_t rule);
      stored_t pick;
      acl_key_t noise;
      int unsigned skip;
      skip = $urandom_range(model.total_rules() - 1);
      void'(model.rules.first(pick));
      repeat (skip) void'(model.rules.next(pick));
      tuple = pick[ACL_RULE_W+:TUPLE_W];
      family = model.tuples[tuple].family;
      rule = acl_rule_t'(pick[ACL_RULE_W-1:0]);
      noise = random_rule().key;
      rule.key = rule.key | (noise & ~model.tuples[tuple].mask);
    endfunction

    task test_acl_delete();
      acl_rule_t rule;
      status_e status;
      int unsigned outcome[status_e];
      $display("[%0d] ACL delete and stash refill", vif.cycle);
      delete_rule(3, FAMILY_V4, spill_first, status);
      check_acl_tables("table variant deleted");
      rule = spill_first;
      rule.range0 = '{valid: 1'b0, index: RANGE_INDEX_W'(5)};
      rule.range1 = '{valid: 1'b1, index: RANGE_INDEX_W'(63)};
      insert_rule(3, FAMILY_V4, rule, status);
      check_acl_tables("refilled bucket pair spills again");
      delete_rule(3, FAMILY_V4, spill_last, status);
      check_acl_tables("stash variant deleted");
      delete_rule(3, FAMILY_V4, spill_last, status);
      check(status == ST_NOT_FOUND, "second delete of a rule is NOT_FOUND");
      delete_rule(5, FAMILY_V4, random_rule(), status);
      delete_rule(4, FAMILY_V4, random_rule(), status);

      $display("[%0d] 200 random ACL deletes", vif.cycle);
      for (int n = 0; n < 200; n++) begin
        int unsigned tuple;
        family_e family;
        if ($urandom_range(4) == 0 || model.total_rules() == 0) begin
          tuple  = 2 + $urandom_range(1);
          family = FAMILY_V4;
          rule   = random_rule();
        end else begin
          pick_rule(tuple, family, rule);
        end
        delete_rule(tuple, family, rule, status);
        outcome[status]++;
        check_acl_tables($sformatf("random delete %0d", n));
      end
      foreach (outcome[status]) begin
        $display("  %s: %0d", status.name(), outcome[status]);
      end
      $display("  stash refills so far: %0d", refills);
      check(refills > 1, "deletes refilled table slots from the stash");

      $display("[%0d] empty tuple 3, then change its mask", vif.cycle);
      while (model.rule_count[3] > 0) begin
        int unsigned tuple;
        family_e family;
        pick_rule(tuple, family, rule);
        if (tuple == 3) begin
          delete_rule(tuple, family, rule, status);
        end
      end
      check_acl_tables("tuple 3 emptied");
      write_mask(3, 1'b1, FAMILY_V4, '1, "mask write on emptied tuple 3");
    endtask

    // Two keys share the way 0 bucket only, so the stash holds entries that suit one way of a
    // freed slot but not the other
    task test_one_way_refill();
      logic [ACL_KEY_W-1:0] differences[$];
      acl_key_t allowed;
      acl_rule_t first;
      acl_rule_t second;
      acl_rule_t variants[$];
      status_e status;
      int unsigned pick;
      $display("[%0d] refill matches the way of the freed slot", vif.cycle);
      allowed = model.tuples[6].mask;
      allowed.src[ADDR_W-1:V4_ADDR_W] = '0;
      allowed.dst[ADDR_W-1:V4_ADDR_W] = '0;
      kernel_vectors(1'b1, allowed, 2'b01, 8, differences);
      first  = model.masked(6, FAMILY_V4, random_rule());
      second = first;
      pick   = 0;
      do begin
        second.key = first.key ^ acl_key_t'(differences[pick]);
        pick++;
      end while (acl_bucket(
          second.key, 1
      ) == acl_bucket(
          first.key, 1
      ) && pick < differences.size());
      check(acl_bucket(second.key, 0) == acl_bucket(first.key, 0) && acl_bucket(second.key, 1
            ) != acl_bucket(first.key, 1), "keys share only the way 0 bucket");

      // Fill both buckets of the first key and spill one variant of each key
      for (int i = 0; i < 5; i++) begin
        first.range0  = '{valid: 1'b1, index: RANGE_INDEX_W'(i)};
        first.rule_id = RULE_ID_W'($urandom);
        insert_rule(6, FAMILY_V4, first, status);
        read_acl_image();
        variants.push_back(first);
      end
      for (int i = 0; i < 3; i++) begin
        second.range0  = '{valid: 1'b1, index: RANGE_INDEX_W'(i)};
        second.rule_id = RULE_ID_W'($urandom);
        insert_rule(6, FAMILY_V4, second, status);
        read_acl_image();
      end
      check_acl_tables("one-way collision set");

      // Drop the first key's stash entry, then free its way 1 slots before its way 0 slots
      delete_rule(6, FAMILY_V4, variants[4], status);
      check_acl_tables("first key's stash entry deleted");
      for (int i = 3; i >= 0; i--) begin
        delete_rule(6, FAMILY_V4, variants[i], status);
        check_acl_tables($sformatf("first key variant %0d deleted", i));
      end
    endtask

    task test_host_updates();
      host_key_t keys[$];
      host_key_t key;
      status_e status;
      $display("[%0d] host replace and delete", vif.cycle);
      foreach (model.hosts[entry]) begin
        keys.push_back(entry);
      end
      // Free one slot of the full bucket pair, then the refused route fits
      host_update(OP_HOST_DELETE, colliding_hosts[2], '0, status);
      check(status == ST_OK, "delete from the full bucket pair");
      host_update(OP_HOST_INSERT, colliding_hosts[5], NEXT_HOP_W'($urandom), status);
      check(status == ST_OK, "refused route fits after the delete");

      for (int n = 0; n < 60; n++) begin
        key = keys[$urandom_range(keys.size()-1)];
        host_update(($urandom_range(1) == 0) ? OP_HOST_REPLACE : OP_HOST_DELETE, key,
                    NEXT_HOP_W'($urandom), status);
      end
      key = keys[0];
      if (model.hosts.exists(key)) begin
        host_update(OP_HOST_REPLACE, key, model.hosts[key], status);
      end
      key = {VRF_W'($urandom), random_address()};
      host_update(OP_HOST_REPLACE, key, NEXT_HOP_W'($urandom), status);
      check(status == ST_NOT_FOUND, "replace of a missing route");
      host_update(OP_HOST_DELETE, key, '0, status);
      check(status == ST_NOT_FOUND, "delete of a missing route");

      check_host_table("after host replace and delete");
    endtask

    task test_reset();
      cmd_t command;
      acl_rule_t rule;
      status_e status;
      $display("[%0d] reset in mid-command", vif.cycle);
      rule = random_rule();
      // Hold a second insert behind the fence, then reset
      insert_rule(6, FAMILY_V4, rule, status);
      rule = random_rule();
      @(negedge vif.clk);
      vif.cmd = rule_command(OP_ACL_INSERT, 6, FAMILY_V4, rule);
      vif.cmd_valid = 1'b1;
      @(negedge vif.clk);
      vif.cmd_valid = 1'b0;
      repeat (12) @(negedge vif.clk);
      check(!vif.cmd_ready, "insert waits at the fence");
      apply_reset(3);
      check(vif.cmd_ready && !vif.cmd_done, "ready in the first cycle after reset");

      // Accept a command in the first cycle after reset and insert during the sweep
      write_mask(6, 1'b1, FAMILY_V4, '1, "mask write right after reset");
      check(vif.sweep, "sweep still running");
      insert_rule(6, FAMILY_V4, random_rule(), status);
      check(status == ST_OK, "insert issued during the sweep");
      wait_sweep();
      check_acl_tables("after reset");
      check_host_table("after reset");
    endtask

    // Reset for exactly one cycle with rules in the stash. The stash count must read zero in
    // every cycle after it, the first ones included.
    task test_short_reset();
      acl_rule_t rule;
      status_e status;
      int unsigned stale;
      $display("[%0d] one-cycle reset with stash entries", vif.cycle);
      write_mask(0, 1'b1, FAMILY_V4, '0, "empty IPv4 mask on tuple 0");

      // Send variants that differ only in a range reference, so four fill the bucket pair and
      // two spill
      rule = random_rule();
      for (int variant = 0; variant < 6; variant++) begin
        rule.range0  = '{valid: 1'b1, index: RANGE_INDEX_W'(variant)};
        rule.rule_id = RULE_ID_W'(variant);
        insert_rule(0, FAMILY_V4, rule, status);
        check(status == ST_OK, $sformatf("variant %0d stored", variant));
      end
      repeat (2) @(negedge vif.clk);
      check(stash_count() == 2 && 32'(vif.stash_used) == 2, $sformatf(
            "two variants spilled: %0d stash entries, count %0d", stash_count(), vif.stash_used));

      // Hold reset low over one clock edge and watch the count through the sweep
      @(negedge vif.clk);
      apply_reset(1);
      stale = 0;
      while (vif.sweep) begin
        if (vif.stash_used != '0) begin
          if (stale == 0) begin
            $display("  stash count %0d at cycle %0d after a one-cycle reset", vif.stash_used,
                     vif.cycle);
          end
          stale++;
        end
        @(negedge vif.clk);
      end
      check(stale == 0, $sformatf("stash count nonzero in %0d cycles after a one-cycle reset",
                                  stale));
      check_acl_tables("after a one-cycle reset");
    endtask

    // Fill IPv4 or IPv6 tuples evenly with the rules of one draw until the first stash spill, then
    // on until the stash is full and an insert is refused
    task test_acl_fill(input bit v6, input int unsigned tuple_limit, input int unsigned draw);
      fhd_aupd_fill_draw stream;
      int unsigned tuple_list[$];
      int unsigned places;
      int unsigned inserts;
      int unsigned spill_rules;
      int unsigned occupancy_target;
      family_e family;
      status_e status;
      bit spilled;
      $display("[%0d] %s fill of draw %0d until the first stash spill", vif.cycle,
               v6 ? "IPv6" : "IPv4", draw);
      apply_reset(3);
      wait_sweep();
      stream = new(draw);
      family = v6 ? FAMILY_V6 : FAMILY_V4;
      for (int t = 0; t < ACL_TUPLES && tuple_list.size() < tuple_limit; t += v6 ? 2 : 1) begin
        tuple_list.push_back(t);
        write_mask(t, 1'b1, family, fill_mask(v6, t), $sformatf("fill mask on tuple %0d", t));
      end
      places = tuple_list.size() * ACL_TABLE_SLOTS;
      occupancy_target = (places * 85 + 99) / 100;
      move_inserts = 0;
      moves_total = 0;
      moves_max = 0;
      probes = 0;
      inserts = 0;
      spill_rules = 0;
      spilled = 1'b0;
      status = ST_OK;

      // Insert round robin over the tuples, one unique identity and rule ID each
      while (status != ST_TABLE_FULL && !(spilled && inserts >= spill_rules + 4000)) begin
        int unsigned tuple;
        acl_rule_t   rule;
        tuple = tuple_list[inserts%tuple_list.size()];
        rule = stream.unique_rule(model, tuple, family, inserts);
        insert_rule(tuple, family, rule, status);
        inserts++;
        if (!spilled && stash_count() > 0) begin
          search_result_t unbounded;
          acl_rule_t stored;
          stored = model.masked(tuple, family, rule);
          search_paths(1'b0, tuple, v6, acl_bucket(stored.key, 0), acl_bucket(stored.key, 1),
                       unbounded, ACL_ROWS, ACL_ROWS);
          $display("  an unbounded search %s", unbounded.found ? $sformatf
                   ("finds a path of %0d moves", unbounded.min_depth) : "finds no path either");
          spilled = 1'b1;
          spill_rules = model.total_rules() - 1;
          $display(
              "[%0d] first stash spill at rule %0d in tuple %0d: %0d of %0d places in use, %0.2f%%",
              vif.cycle, inserts, tuple, spill_rules, places, 100.0 * spill_rules / places);
          $display("  moves so far: %0d inserts moved entries, %0d moves, longest path %0d",
                   move_inserts, moves_total, moves_max);
        end
        if (inserts % FILL_CHECK_PERIOD == 0) begin
          $display("[%0d] %0d inserts, %0d rules, stash %0d, %0d moves, %0d probes", vif.cycle,
                   inserts, model.total_rules(), vif.stash_used, moves_total, probes);
          check_acl_tables($sformatf("fill at %0d inserts", inserts));
        end
      end
      // The target applies to the whole ACL, every tuple filled alike
      check(
          spilled && (tuple_list.size() * (v6 ? 2 : 1) < ACL_TUPLES ||
                      spill_rules >= occupancy_target),
          $sformatf(
          "%s occupancy at the first spill: %0d rules, target %0d",
          v6 ? "IPv6" : "IPv4",
          spill_rules,
          occupancy_target
          ));
      check(status == ST_TABLE_FULL, "fill ends in TABLE_FULL with the stash full");
      $display("[%0d] %0d inserts: %0d rules in the tables, stash %0d, longest path %0d",
               vif.cycle, inserts, model.total_rules() - stash_count(), stash_count(), moves_max);
      $display("  %0d probes of moving rules, %0d missing", probes, lost);
      check_acl_tables($sformatf("%s fill", v6 ? "IPv6" : "IPv4"));
    endtask

    // Fill the host table to its rated size, where every refusal is a failure
    task test_host_fill();
      int unsigned refusals;
      int unsigned attempts;
      status_e status;
      $display("[%0d] host fill to %0d routes", vif.cycle, HOST_RATED);
      apply_reset(3);
      wait_sweep();
      refusals = 0;
      attempts = 0;
      move_inserts = 0;
      moves_total = 0;
      moves_max = 0;
      probes = 0;
      while (model.hosts.num() < HOST_RATED && refusals < 16) begin
        host_key_t key;
        do begin
          key = {VRF_W'($urandom), random_address()};
        end while (model.hosts.exists(
            key
        ));
        host_update(OP_HOST_INSERT, key, NEXT_HOP_W'($urandom), status);
        attempts++;
        if (status == ST_TABLE_FULL) begin
          refusals++;
          $display("  TABLE_FULL at %0d routes", model.hosts.num());
        end
        if (attempts % 4096 == 0) begin
          $display("[%0d] %0d routes, %0d refusals, %0d moves, longest path %0d, %0d probes",
                   vif.cycle, model.hosts.num(), refusals, moves_total, moves_max, probes);
        end
      end
      $display("[%0d] %0d routes stored in %0d inserts, %0.2f%% of %0d slots, %0d TABLE_FULL",
               vif.cycle, model.hosts.num(), attempts,
               100.0 * model.hosts.num() / (HOST_WAYS * HOST_ROWS * HOST_SLOTS),
               HOST_WAYS * HOST_ROWS * HOST_SLOTS, refusals);
      $display("  %0d inserts moved routes, %0d moves, longest path %0d", move_inserts,
               moves_total, moves_max);
      check(refusals == 0, $sformatf(
            "host fill to %0d routes meets %0d TABLE_FULL", HOST_RATED, refusals));
      check_host_table("host fill");
    endtask

    // Run every test from reset
    task run();
      int unsigned draw;
      draw = 1;
      void'($value$plusargs("draw=%d", draw));
      vif.cmd_valid = 1'b0;
      vif.cmd = '0;
      vif.peek_acl_en = 1'b0;
      vif.peek_acl_addr = '0;
      vif.peek_host_en = 1'b0;
      vif.peek_host_addr = '0;
      fork
        monitor_writes();
        watchdog($test$plusargs("fill") ? FILL_CYCLE_LIMIT : CYCLE_LIMIT);
      join_none
      apply_reset(4);
      wait_sweep();
      $display("[%0d] sweep done", vif.cycle);

      test_tuple_masks();
      test_range_writes();
      test_rule_refusals();
      test_random_rules();
      test_colliding_keys();
      test_stash_spill();
      test_random_hosts();
      test_host_full();
      check_host_table("after host inserts");
      test_acl_delete();
      test_one_way_refill();
      test_host_updates();
      test_reset();
      test_short_reset();
      $display("  %0d inserts moved entries, %0d moves, longest path %0d, %0d probes",
               move_inserts, moves_total, moves_max, probes);

      // Run the fills, about 40 seconds of simulation, only when asked
      if ($test$plusargs("fill")) begin
        test_acl_fill(1'b0, ACL_TUPLES, draw);
        test_acl_fill(1'b1, ACL_TUPLES / 2, draw);
        test_host_fill();
      end else begin
        test_acl_fill(1'b0, 1, draw);
        $display("[%0d] full fills skipped, run with +fill", vif.cycle);
      end
      $display("  %0d IPv6 inserts placed otherwise than the model", v6_differences);

      $display("%0d passed, %0d failed", passed, failed);
    endtask
  endclass

endpackage

// ACL occupancy at the first stash spill

module fhd_aupd_occupancy_tb;
  import fhd_pkg::*;
  import fhd_aupd_ref_pkg::*;

  localparam int unsigned TARGET_PERCENT = 85;
  localparam int unsigned TABLE_SLOTS = ACL_WAYS * ACL_ROWS * ACL_SLOTS;

  int unsigned passed;
  int unsigned failed;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // Fill every tuple of one family round robin with the rules of one draw until a search fails,
  // and return the rules placed before that insert
  function automatic int unsigned fill(input fhd_aupd_model model, input bit v6,
                                       input int unsigned draw, output int unsigned spill_tuple);
    fhd_aupd_fill_draw stream;
    family_e family;
    int unsigned tuples[$];
    int unsigned inserts;
    stream = new(draw);
    family = v6 ? FAMILY_V6 : FAMILY_V4;
    model.clear();
    for (int t = 0; t < ACL_TUPLES; t += v6 ? 2 : 1) begin
      model.apply_mask(t, 1'b1, family, fill_mask(v6, t));
      tuples.push_back(t);
    end

    // Insert one unique identity and rule ID at a time
    inserts = 0;
    forever begin
      int unsigned tuple;
      acl_rule_t   rule;
      acl_rule_t   stored;
      slot_ref_t   written[$];
      tuple = tuples[inserts%tuples.size()];
      rule = stream.unique_rule(model, tuple, family, inserts);
      stored = model.masked(tuple, family, rule);
      if (!model.place_rule(tuple, stored, written)) begin
        spill_tuple = tuple;
        return model.total_rules();
      end
      model.add_rule(tuple, stored);
      inserts++;
    end
  endfunction

  // Count the rules in the model's buckets, each of which must be a rule the model holds, in a
  // bucket of its own and stored once
  function automatic int unsigned stored_once(input fhd_aupd_model model, input bit v6);
    bit seen[stored_t];
    int unsigned count;
    count = 0;
    for (int t = 0; t < ACL_TUPLES; t += v6 ? 2 : 1) begin
      for (int w = 0; w < ACL_WAYS; w++) begin
        for (int row = 0; row < ACL_ROWS; row++) begin
          for (int s = 0; s < ACL_SLOTS; s++) begin
            stored_t entry;
            if (!model.slot_used[t][w][row][s]) begin
              continue;
            end
            entry = {TUPLE_W'(t), model.slot_rule[t][w][row][s]};
            if (acl_bucket(model.slot_rule[t][w][row][s].key, w) != row) begin
              return 0;
            end
            if (!model.rules.exists(entry) || seen.exists(entry)) begin
              return 0;
            end
            seen[entry] = 1'b1;
            count++;
          end
        end
      end
    end
    return count;
  endfunction

  // Run the draws of one family and compare the lowest first-spill occupancy with the target
  function automatic void run_family(input fhd_aupd_model model, input bit v6,
                                     input int unsigned draws);
    string family;
    int unsigned places;
    int unsigned target;
    int unsigned lowest;
    int unsigned lowest_draw;
    int unsigned highest;
    int unsigned under;
    longint unsigned sum;
    family = v6 ? "IPv6" : "IPv4";
    places = (v6 ? ACL_TUPLES / 2 : ACL_TUPLES) * TABLE_SLOTS;
    target = (places * TARGET_PERCENT + 99) / 100;
    lowest = places;
    lowest_draw = 0;
    highest = 0;
    under = 0;
    sum = 0;
    $display(
        "%s: %0d slots, target %0d rules (%0d%%) before the first spill, search list %0d buckets per way, depth %0d moves",
        family, places, target, TARGET_PERCENT, model.search_list, SEARCH_DEPTH);
    for (int unsigned draw = 1; draw <= draws; draw++) begin
      int unsigned rules;
      int unsigned spill_tuple;
      rules = fill(model, v6, draw, spill_tuple);
      check(stored_once(model, v6) == rules, $sformatf(
            "%s draw %0d: the tables hold %0d rules once each in their own buckets",
            family,
            draw,
            rules
            ));
      $display("%s draw %0d: first spill in tuple %0d after %0d rules, %0.2f%%", family, draw,
               spill_tuple, rules, 100.0 * rules / places);
      if (rules < lowest) begin
        lowest = rules;
        lowest_draw = draw;
      end
      highest = (rules > highest) ? rules : highest;
      under += (rules < target) ? 1 : 0;
      sum += rules;
    end
    $display(
        "%s over draws 1 to %0d: lowest %0.2f%% (draw %0d), mean %0.2f%%, highest %0.2f%%, %0d of %0d draws under %0d%%",
        family, draws, 100.0 * lowest / places, lowest_draw, 100.0 * sum / draws / places,
        100.0 * highest / places, under, draws, TARGET_PERCENT);
    check(draws > 0 && lowest >= target, $sformatf(
          "%s lowest first-spill occupancy over %0d draws is %0d rules, %0.2f%%, target %0d%%",
          family,
          draws,
          lowest,
          100.0 * lowest / places,
          TARGET_PERCENT
          ));
  endfunction

  // Read a decimal plusarg value of 1 to 999,999,999
  function automatic bit decimal(input string text, output int unsigned value);
    value = 0;
    if (text.len() == 0 || text.len() > 9) begin
      return 1'b0;
    end
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] < "0" || text[i] > "9") begin
        return 1'b0;
      end
    end
    value = text.atoi();
    return value > 0;
  endfunction

  initial begin
    fhd_aupd_model model;
    string         text;
    string         family;
    int unsigned   draws;
    int unsigned   search_list;
    passed = 0;
    failed = 0;
    model  = new();

    // Take the family, which has no default
    family = "";
    void'($value$plusargs("family=%s", family));
    if (family != "v4" && family != "v6") begin
      check(1'b0, $sformatf("+family must be v4 or v6, got '%s'", family));
    end

    // Take the draw count and the search list bound, or their defaults
    draws = 1000;
    if ($value$plusargs("draws=%s", text) && !decimal(text, draws)) begin
      check(1'b0, $sformatf("+draws must be a positive number, got '%s'", text));
    end
    search_list = model.search_list;
    if ($value$plusargs("search_list=%s", text) && !decimal(text, search_list)) begin
      check(1'b0, $sformatf("+search_list must be a positive number, got '%s'", text));
    end

    if (failed == 0) begin
      model.search_list = search_list;
      run_family(model, family == "v6", draws);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

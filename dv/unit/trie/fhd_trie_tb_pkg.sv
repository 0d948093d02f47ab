// Trie testbench classes

package fhd_trie_tb_pkg;
  import fhd_pkg::*;

  typedef virtual fhd_trie_tb_if tb_vif_t;
  typedef virtual fhd_bank_if #(
      .ADDR_W(NODE_ADDR_W),
      .DATA_W(NODE_PORT_W)
  ) node_vif_t;

  typedef bit [TRIE_KEY_W-1:0] trie_key_t;
  typedef bit [NEXT_HOP_W-1:0] next_hop_t;
  typedef bit [89:0] node_id_t;

  localparam int unsigned REGIONS = 2;
  localparam int unsigned RESULT_REGION_ROWS = 1 << 17;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned ERROR_LIMIT = 100;
  localparam int unsigned SLASH48_LENGTH = STRIDE * (SLASH48_LEVEL + 1);
  localparam int unsigned SLASH48_NODE_LENGTH = STRIDE * SLASH48_LEVEL;

  // Roots with directed level-7 nodes, then roots with random level-7 nodes
  localparam int unsigned ROOT_SLASH48_ALONE = 8;
  localparam int unsigned ROOT_SLASH48_INTERNAL = 9;
  localparam int unsigned ROOT_SLASH48_CHILD = 10;
  localparam int unsigned ROOT_SLASH48_ENDS = 11;
  localparam int unsigned ROOT_SLASH48_FULL = 12;
  localparam int unsigned ROOT_SLASH48_RANDOM = 13;
  localparam int unsigned ROOT_RANDOM_END = 16;

  // A random root left as plain nodes, with its single-child chains unmerged
  localparam int unsigned ROOT_PLAIN = 3;

  // One root per skip row level k and length m (k + m <= 10), then a level-7 node with /48 bits
  // beside skip rows below it, then IPv4 roots
  localparam int unsigned SKIP_LAST_LEVEL = LEVELS - 2;
  localparam int unsigned SKIP_CASES = 45;
  localparam int unsigned ROOT_SKIP_FIRST = ROOT_RANDOM_END;
  localparam int unsigned ROOT_SKIP_SLASH48 = ROOT_SKIP_FIRST + SKIP_CASES;
  localparam int unsigned ROOT_V4_FIRST = ROOT_SKIP_SLASH48 + 1;
  localparam int unsigned V4_ROOTS = 6;

  // Roots with a prefix at every level of one path, whose row at one level is typed as a skip row
  // that no command writes: of zero levels, or of a chain that runs past level 10
  localparam int unsigned ROOT_BAD_FIRST = ROOT_V4_FIRST + V4_ROOTS;
  localparam int unsigned BAD_ROOTS = 2 * LEVELS;
  localparam int unsigned MAX_ROOTS = ROOT_BAD_FIRST + BAD_ROOTS;
  localparam int unsigned V4_KEY_SHIFT = TRIE_KEY_W - V4_KEY_OFFSET - V4_ADDR_W;

  typedef struct {
    int unsigned root;
    int unsigned length;
    trie_key_t   value;
    next_hop_t   next_hop;
  } prefix_t;

  typedef struct {
    int unsigned level;
    int unsigned addr;
    bit [NODE_PORT_W-1:0] word;
  } node_write_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned     root;
    bit              root_valid;
    trie_key_t       key;
    bit              hit;
    int unsigned     length;
    next_hop_t       next_hop;
  } expect_t;

  // Skip case of a directed root: chain level and length
  typedef struct {
    int unsigned level;
    int unsigned levels;
  } skip_case_t;

  function automatic skip_case_t skip_case(int unsigned index);
    int unsigned count = 0;
    for (int unsigned level = SKIP_FIRST_LEVEL; level <= SKIP_LAST_LEVEL; level++) begin
      for (int unsigned levels = 1; level + levels < LEVELS; levels++) begin
        if (count == index) begin
          return '{level: level, levels: levels};
        end
        count++;
      end
    end
    $fatal(1, "no skip case %0d", index);
  endfunction

  // Level and level count of the corrupted row of a root
  function automatic int unsigned bad_level(int unsigned root);
    return (root - ROOT_BAD_FIRST) / 2;
  endfunction

  function automatic int unsigned bad_count(int unsigned root);
    return ((root - ROOT_BAD_FIRST) % 2 == 1) ? LEVELS - bad_level(root) : 0;
  endfunction

  // Place an IPv4 address in the trie key
  function automatic bit [TRIE_KEY_W-1:0] v4_key(bit [V4_ADDR_W-1:0] addr);
    return TRIE_KEY_W'(addr) << V4_KEY_SHIFT;
  endfunction

  // Keep the top bits of a key
  function automatic trie_key_t length_mask(int unsigned length);
    return {TRIE_KEY_W{1'b1}} << (TRIE_KEY_W - length);
  endfunction

  // Find the level whose node holds a prefix
  function automatic int unsigned prefix_level(int unsigned length);
    if (length == TRIE_KEY_W) begin
      return LEVELS - 1;
    end
    if (length == SLASH48_LENGTH) begin
      return SLASH48_LEVEL;
    end
    return length / STRIDE;
  endfunction

  // Pick the stride bits of a key at one level
  function automatic bit [STRIDE-1:0] level_bits(trie_key_t key, int unsigned level);
    return STRIDE'(key >> (TRIE_KEY_W - STRIDE * (level + 1)));
  endfunction

  class tb_random;
    local bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) begin
        state = 1;
      end
    endfunction

    // Step a xorshift generator
    function bit [63:0] next64();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function int unsigned below(int unsigned limit);
      return int'(next64() % 64'(limit));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function trie_key_t key();
      return trie_key_t'({next64(), next64()});
    endfunction
  endclass

  class tb_node;
    int unsigned                        root;
    int unsigned                        level;
    trie_key_t                          path;
    bit          [    INT_BITMAP_W-1:0] int_bitmap;
    bit          [    EXT_BITMAP_W-1:0] ext_bitmap;
    next_hop_t                          int_hop        [    INT_BITMAP_W];
    next_hop_t                          ext_hop        [    EXT_BITMAP_W];
    bit          [SLASH48_BITMAP_W-1:0] slash48_bitmap;
    next_hop_t                          slash48_hop    [SLASH48_BITMAP_W];
    int unsigned                        addr;

    // Set on the first node of a chain that one skip row stands for
    bit                                 is_skip;
    int unsigned                        skip_levels;
    bit          [      SKIP_KEY_W-1:0] skip_key;
    tb_node                             target;

    function new(int unsigned root, int unsigned level, trie_key_t path);
      this.root = root;
      this.level = level;
      this.path = path;
      int_bitmap = '0;
      ext_bitmap = '0;
      slash48_bitmap = '0;
      addr = 0;
      is_skip = 1'b0;
      skip_levels = 0;
      skip_key = '0;
      target = null;
    endfunction
  endclass

  // Lays out a prefix set as node and result arrays
  class tb_trie_builder;
    tb_random    rng;
    tb_node      nodes                 [node_id_t];
    node_write_t node_writes           [   LEVELS] [$];
    next_hop_t   results[int unsigned];
    bit          root_used             [MAX_ROOTS];
    int unsigned root_addr             [MAX_ROOTS];
    int unsigned node_count;
    int unsigned largest_array         [   LEVELS];
    bit          compress_root         [MAX_ROOTS];
    int unsigned skip_rows             [   LEVELS];

    function new(tb_random rng);
      this.rng = rng;
      compress_root = '{default: 1'b1};
      skip_rows = '{default: 0};
    endfunction

    function node_id_t node_id(int unsigned root, int unsigned level, trie_key_t path);
      return {16'(root), 8'(level), path};
    endfunction

    function tb_node get_node(int unsigned root, int unsigned level, trie_key_t path);
      node_id_t id = node_id(root, level, path);
      if (!nodes.exists(id)) begin
        nodes[id] = new(root, level, path);
      end
      return nodes[id];
    endfunction

    // Mark a root in use even with no prefixes, so it walks an empty node
    function void add_root(int unsigned root);
      tb_node unused_node;
      unused_node = get_node(root, 0, '0);
      root_used[root] = 1'b1;
    endfunction

    // Set the bits of one prefix along its path
    function void add(prefix_t prefix);
      int unsigned last;
      last = prefix_level(prefix.length);
      add_root(prefix.root);
      for (int unsigned level = 0; level <= last; level++) begin
        tb_node node;
        bit [STRIDE-1:0] child;
        node  = get_node(prefix.root, level, prefix.value & length_mask(STRIDE * level));
        child = level_bits(prefix.value, level);
        if (level < last) begin
          node.ext_bitmap[child] = 1'b1;
        end else if (prefix.length == TRIE_KEY_W) begin
          node.ext_bitmap[child] = 1'b1;
          node.ext_hop[child] = prefix.next_hop;
        end else if (prefix.length == SLASH48_LENGTH) begin
          node.slash48_bitmap[child] = 1'b1;
          node.slash48_hop[child] = prefix.next_hop;
        end else begin
          int unsigned relative;
          int unsigned index;
          relative = prefix.length - STRIDE * level;
          index = (1 << relative) - 1 + int'(child >> (STRIDE - relative));
          node.int_bitmap[index] = 1'b1;
          node.int_hop[index] = prefix.next_hop;
        end
      end
    endfunction

    // Find the node below a child index
    function tb_node child_node(tb_node node, int unsigned child);
      trie_key_t path;
      path = node.path | (trie_key_t'(child) << (TRIE_KEY_W - STRIDE * (node.level + 1)));
      return nodes[node_id(node.root, node.level+1, path)];
    endfunction

    // A node that a skip row can stand for: no result, no /48 bit and exactly one child
    function bit chain_node(tb_node node);
      return node.level >= SKIP_FIRST_LEVEL && node.level <= SKIP_LAST_LEVEL &&
          node.int_bitmap == '0 && node.slash48_bitmap == '0 && $countones(node.ext_bitmap) == 1;
    endfunction

    function int unsigned only_child(tb_node node);
      for (int unsigned child = 0; child < EXT_BITMAP_W; child++) begin
        if (node.ext_bitmap[child]) begin
          return child;
        end
      end
      return 0;
    endfunction

    // Replace every maximal chain below a node with one skip row
    function void compress_below(tb_node node);
      if (node.level + 1 >= LEVELS) begin
        return;
      end
      for (int unsigned child = 0; child < EXT_BITMAP_W; child++) begin
        if (node.ext_bitmap[child]) begin
          tb_node first = child_node(node, child);
          tb_node below = first;
          int unsigned levels = 0;
          bit [SKIP_KEY_W-1:0] key = '0;
          while (chain_node(
              below
          )) begin
            int unsigned next = only_child(below);
            key[SKIP_KEY_W-1-STRIDE*levels-:STRIDE] = STRIDE'(next);
            levels++;
            below = child_node(below, next);
          end
          if (levels > 0) begin
            first.is_skip = 1'b1;
            first.skip_levels = levels;
            first.skip_key = key;
            first.target = below;
          end
          compress_below(below);
        end
      end
    endfunction

    function void compress();
      for (int unsigned root = 0; root < MAX_ROOTS; root++) begin
        if (root_used[root] && compress_root[root]) begin
          compress_below(nodes[node_id(root, 0, '0)]);
        end
      end
    endfunction

    // Place arrays level by level from the region base
    function void layout(int unsigned region);
      tb_node      waiting     [LEVELS] [$];
      int unsigned node_next   [LEVELS];
      int unsigned node_end    [LEVELS];
      int unsigned result_next;

      for (int unsigned level = 0; level < LEVELS; level++) begin
        node_next[level] = region * (LEVEL_ROWS[level] / REGIONS);
        node_end[level]  = node_next[level] + LEVEL_ROWS[level] / REGIONS;
        node_writes[level].delete();
      end
      result_next = region * RESULT_REGION_ROWS;
      results.delete();
      node_count = 0;
      largest_array = '{default: 0};
      skip_rows = '{default: 0};

      for (int unsigned root = 0; root < MAX_ROOTS; root++) begin
        if (root_used[root]) begin
          tb_node node = nodes[node_id(root, 0, '0)];
          node.addr = node_next[0] + root;
          root_addr[root] = node.addr;
          waiting[0].push_back(node);
        end
      end

      for (int unsigned level = 0; level < LEVELS; level++) begin
        foreach (waiting[level][i]) begin
          tb_node node = waiting[level][i];
          node_t word;
          int unsigned children = 0;
          int unsigned max_rows;
          int unsigned result_rows = 0;
          bit corrupted;

          // Write a skip row and give its target a one-row block
          if (node.is_skip) begin
            skip_t       skip;
            int unsigned target_level = level + node.skip_levels;
            skip.reserved = SKIP_RESERVED_W'({rng.next64(), rng.next64()});
            skip.levels = SKIP_LEVELS_W'(node.skip_levels);
            skip.key = node.skip_key;
            node.target.addr = node_next[target_level];
            node_next[target_level]++;
            if (node_next[target_level] > node_end[target_level]) begin
              $fatal(1, "level %0d region %0d is full", target_level, region);
            end
            skip.target = CHILD_BASE_W'(node.target.addr);
            waiting[target_level].push_back(node.target);
            if (level == SLASH48_LEVEL) begin
              node7_t row;
              row.slash48_bitmap = '0;
              row.skip = 1'b1;
              row.node = node_t'(skip);
              node_writes[level].push_back('{level: level, addr: node.addr, word: row});
            end else begin
              node_writes[level].push_back('{level: level, addr: node.addr,
                                           word: NODE_PORT_W'({1'b1, skip})});
            end
            skip_rows[level]++;
            node_count++;
            continue;
          end

          // Allocate the child array
          word.child_base = CHILD_BASE_W'(rng.next64());
          if (level < LEVELS - 1 && node.ext_bitmap != 0) begin
            word.child_base = CHILD_BASE_W'(node_next[level+1]);
            for (int unsigned child = 0; child < EXT_BITMAP_W; child++) begin
              if (node.ext_bitmap[child]) begin
                tb_node below = child_node(node, child);
                below.addr = node_next[level+1] + children;
                waiting[level+1].push_back(below);
                children++;
              end
            end
            node_next[level+1] += children;
            if (node_next[level+1] > node_end[level+1]) begin
              $fatal(1, "level %0d region %0d is full", level + 1, region);
            end
          end

          // Allocate the result array
          word.result_base = RESULT_BASE_W'(rng.next64());
          for (int unsigned index = 0; index < INT_BITMAP_W; index++) begin
            if (node.int_bitmap[index]) begin
              results[result_next+result_rows] = node.int_hop[index];
              result_rows++;
            end
          end
          if (level == SLASH48_LEVEL) begin
            for (int unsigned child = 0; child < SLASH48_BITMAP_W; child++) begin
              if (node.slash48_bitmap[child]) begin
                results[result_next+result_rows] = node.slash48_hop[child];
                result_rows++;
              end
            end
          end
          if (level == LEVELS - 1) begin
            for (int unsigned child = 0; child < EXT_BITMAP_W; child++) begin
              if (node.ext_bitmap[child]) begin
                results[result_next+result_rows] = node.ext_hop[child];
                result_rows++;
              end
            end
          end
          max_rows = INT_BITMAP_W + ((level == SLASH48_LEVEL || level == LEVELS - 1)
              ? EXT_BITMAP_W : 0);
          if (result_rows > max_rows) begin
            $fatal(1, "level %0d node holds %0d results", level, result_rows);
          end
          if (result_rows > largest_array[level]) begin
            largest_array[level] = result_rows;
          end
          if (result_rows > 0) begin
            word.result_base = RESULT_BASE_W'(result_next);
            result_next += result_rows;
          end

          word.int_bitmap = node.int_bitmap;
          word.ext_bitmap = node.ext_bitmap;

          // Corrupt the row by its type bit and level count, keeping the other node fields
          corrupted = (node.root >= ROOT_BAD_FIRST) && (level == bad_level(node.root));
          if (corrupted) begin
            skip_t bad;
            bad = skip_t'(word);
            bad.levels = SKIP_LEVELS_W'(bad_count(node.root));
            word = node_t'(bad);
          end
          if (level == SLASH48_LEVEL) begin
            node7_t row;
            row.slash48_bitmap = node.slash48_bitmap;
            row.skip = corrupted;
            row.node = word;
            node_writes[level].push_back('{level: level, addr: node.addr, word: row});
          end else begin
            node_writes[level].push_back('{level: level, addr: node.addr,
                                         word: NODE_PORT_W'({corrupted, word})});
          end
          node_count++;
        end
      end
    endfunction
  endclass

  // Builds tables, drives walks and checks every best match
  class tb_trie_test;
    tb_vif_t tb;
    node_vif_t node_vif[LEVELS];
    tb_random rng;
    int unsigned passed;
    int unsigned failed;
    int unsigned rounds;
    int unsigned walks;

    prefix_t prefixes[REGIONS][MAX_ROOTS][$];
    bit root_used[REGIONS][MAX_ROOTS];
    int unsigned root_addr[REGIONS][MAX_ROOTS];
    next_hop_t results[REGIONS][int unsigned];
    expect_t pending[$];
    bit [LEVELS-1:0] read_plan[longint unsigned];
    next_hop_t hop_next;
    bit stop_monitor;
    int unsigned max_grant_wait;
    int unsigned check_region;
    int unsigned hits_by_level[LEVELS+1];
    int unsigned misses;
    int unsigned rootless;
    int unsigned error_limit;
    int unsigned slash48_hits;
    int unsigned full_array_hits;
    tb_trie_builder builders[REGIONS];
    trie_key_t skip_base[REGIONS][MAX_ROOTS];
    int unsigned skip_walks[LEVELS][SKIP_MAX_LEVELS+1][SKIP_MAX_LEVELS+1];
    int unsigned skip_matches;
    int unsigned skip_mismatches;
    int unsigned skip_mismatch_hits;
    int unsigned skip_level7_walks;
    int unsigned skip_v4_walks;
    int unsigned slash48_over_skip_hits;
    trie_key_t bad_base[REGIONS][MAX_ROOTS];
    int unsigned bad_walks[MAX_ROOTS];

    function new(tb_vif_t tb, node_vif_t node_vif[LEVELS], bit [63:0] seed);
      this.tb = tb;
      this.node_vif = node_vif;
      rng = new(seed);
      passed = 0;
      failed = 0;
      hop_next = 1;
      max_grant_wait = 0;
      rounds = 8;
      walks = 3000;
      error_limit = ERROR_LIMIT;
      skip_walks = '{default: '{default: '{default: 0}}};
      skip_matches = 0;
      skip_mismatches = 0;
      skip_mismatch_hits = 0;
      skip_level7_walks = 0;
      skip_v4_walks = 0;
      slash48_over_skip_hits = 0;
      bad_walks = '{default: 0};
      void'($value$plusargs("rounds=%d", rounds));
      void'($value$plusargs("walks=%d", walks));
      void'($value$plusargs("error_limit=%d", error_limit));
    endfunction

    function void fail(string message);
      failed++;
      if (failed <= REPORT_LIMIT) begin
        $display("FAIL cycle %0d: %s", tb.cycle, message);
      end
      if (failed >= error_limit) begin
        $display("stopping at the error limit of %0d", error_limit);
        $display("%0d passed, %0d failed", passed, failed);
        $finish(1);
      end
    endfunction

    // Draw a length, mostly at level boundaries
    function int unsigned draw_length();
      if (rng.chance(60)) begin
        int unsigned boundary;
        int signed   length;
        boundary = STRIDE * rng.below(LEVELS + 1);
        length   = int'(boundary) + int'(rng.below(3)) - 1;
        if (length < 0) begin
          length = 0;
        end
        if (length > int'(TRIE_KEY_W)) begin
          length = TRIE_KEY_W;
        end
        return length;
      end
      return rng.below(TRIE_KEY_W + 1);
    endfunction

    // Add a prefix unless the same one is present
    function void add_prefix(int unsigned region, int unsigned root, int unsigned length,
                             trie_key_t value);
      prefix_t prefix;
      value &= length_mask(length);
      foreach (prefixes[region][root][i]) begin
        if (prefixes[region][root][i].length == length &&
            prefixes[region][root][i].value == value) begin
          return;
        end
      end
      prefix = '{root: root, length: length, value: value, next_hop: hop_next};
      hop_next++;
      prefixes[region][root].push_back(prefix);
    endfunction

    // Fill one region with random prefix sets
    function void make_prefixes(int unsigned region, int unsigned round);
      for (int unsigned root = 0; root < MAX_ROOTS; root++) begin
        prefixes[region][root].delete();
        root_used[region][root] = 1'b0;
      end

      // Root 0 nests a prefix of every length on one path
      begin
        trie_key_t base = rng.key();
        for (int unsigned length = 0; length <= TRIE_KEY_W; length++) begin
          if (round == 0 || rng.chance(50)) begin
            add_prefix(region, 0, length, base);
          end
        end
        root_used[region][0] = 1'b1;
      end

      // Root 1 stays empty and root 2 is left without a valid entry
      root_used[region][1] = 1'b1;

      // Other roots draw clustered random prefixes and a few deep groups
      for (int unsigned root = ROOT_PLAIN; root < ROOT_SLASH48_ALONE; root++) begin
        int unsigned count = 20 + rng.below(140);
        root_used[region][root] = 1'b1;
        repeat (3) begin
          trie_key_t base = rng.key();
          for (int unsigned length = STRIDE * (LEVELS - 1); length <= TRIE_KEY_W; length++) begin
            if (rng.chance(50)) begin
              add_prefix(region, root, length, base);
            end
          end
          repeat (4) begin
            add_prefix(region, root, TRIE_KEY_W, base ^ trie_key_t'(rng.below(1 << STRIDE)));
          end
        end
        for (int unsigned i = 0; i < count; i++) begin
          int unsigned length = draw_length();
          trie_key_t   value = rng.key();
          if (prefixes[region][root].size() > 0 && rng.chance(60)) begin
            prefix_t near;
            int unsigned keep;
            near  = prefixes[region][root][rng.below(prefixes[region][root].size())];
            keep  = rng.below(TRIE_KEY_W + 1);
            value = (near.value & length_mask(keep)) | (value & ~length_mask(keep));
          end
          add_prefix(region, root, length, value);
        end
      end

      make_slash48_prefixes(region);
      make_skip_prefixes(region);
      make_v4_prefixes(region);
      make_bad_prefixes(region);
    endfunction

    // A prefix in every level's node on one path, so that no row on it is a skip row
    function void make_bad_prefixes(int unsigned region);
      for (int unsigned root = ROOT_BAD_FIRST; root < MAX_ROOTS; root++) begin
        trie_key_t base = rng.key();
        bad_base[region][root] = base;
        root_used[region][root] = 1'b1;
        for (int unsigned level = 0; level < LEVELS; level++) begin
          int unsigned length = STRIDE * level + rng.below(STRIDE);
          if (length == SLASH48_LENGTH) begin
            length++;
          end
          add_prefix(region, root, length, base);
        end
        add_prefix(region, root, TRIE_KEY_W, base);
      end
    endfunction

    // One chain per skip case, with a prefix in the node above it and one in its target
    function void make_skip_prefixes(int unsigned region);
      trie_key_t   base;
      int unsigned length;

      for (int unsigned index = 0; index < SKIP_CASES; index++) begin
        skip_case_t  chain = skip_case(index);
        int unsigned root = ROOT_SKIP_FIRST + index;
        int unsigned target_level = chain.level + chain.levels;
        base = rng.key();
        skip_base[region][root] = base;
        root_used[region][root] = 1'b1;
        add_prefix(region, root, STRIDE * (chain.level - 1) + rng.below(STRIDE), base);

        // A level-10 target holds /66 bits beside an internal prefix
        if (target_level == LEVELS - 1) begin
          add_prefix(region, root, TRIE_KEY_W, base);
          add_prefix(region, root, TRIE_KEY_W, base ^ trie_key_t'(1 + rng.below(63)));
          add_prefix(region, root, STRIDE * target_level + rng.below(STRIDE), base);
        end else begin
          // A /48 belongs to level 7, so it cannot mark a level-8 target
          length = STRIDE * target_level + rng.below(STRIDE);
          if (length == SLASH48_LENGTH && target_level != SLASH48_LEVEL) begin
            length++;
          end
          add_prefix(region, root, length, base);
          if (rng.chance(50)) begin
            add_prefix(region, root, TRIE_KEY_W, base ^ (trie_key_t'(1 + rng.below(63
                       )) << (TRIE_KEY_W - STRIDE * (target_level + 1))));
          end
        end
      end

      // A level-7 node with /48 bits and internal prefixes, and skip rows below two of its children
      base = rng.key();
      skip_base[region][ROOT_SKIP_SLASH48] = base;
      root_used[region][ROOT_SKIP_SLASH48] = 1'b1;
      add_prefix(region, ROOT_SKIP_SLASH48, SLASH48_LENGTH, base);
      add_prefix(region, ROOT_SKIP_SLASH48, SLASH48_NODE_LENGTH + 2, base);
      add_prefix(region, ROOT_SKIP_SLASH48, TRIE_KEY_W, base);
      base = slash48_key(base, int'(level_bits(base, SLASH48_LEVEL)) ^ 5) |
          (rng.key() & ~length_mask(SLASH48_LENGTH));
      add_prefix(region, ROOT_SKIP_SLASH48, SLASH48_LENGTH, base);
      add_prefix(region, ROOT_SKIP_SLASH48, STRIDE * (SLASH48_LEVEL + 2) + 3, base);
      add_prefix(region, ROOT_SKIP_SLASH48, SLASH48_LENGTH, slash48_key(
                 base, int'(level_bits(base, SLASH48_LEVEL)) ^ 9));
    endfunction

    // IPv4 routes, whose chains lie between levels 1 and 6
    function void make_v4_prefixes(int unsigned region);
      bit [V4_ADDR_W-1:0] addr;
      int unsigned root = ROOT_V4_FIRST;

      for (int unsigned index = 0; index < V4_ROOTS; index++) begin
        root_used[region][ROOT_V4_FIRST+index] = 1'b1;
      end

      // A lone /32
      addr = V4_ADDR_W'(rng.next64());
      add_prefix(region, root, V4_KEY_OFFSET + 32, v4_key(addr));
      root++;

      // A lone /24
      addr = V4_ADDR_W'(rng.next64());
      add_prefix(region, root, V4_KEY_OFFSET + 24, v4_key(addr));
      root++;

      // A default route and a /8
      addr = V4_ADDR_W'(rng.next64());
      add_prefix(region, root, V4_KEY_OFFSET, v4_key(addr));
      add_prefix(region, root, V4_KEY_OFFSET + 8, v4_key(addr));
      root++;

      // A /16 with two /32s under it
      addr = V4_ADDR_W'(rng.next64());
      add_prefix(region, root, V4_KEY_OFFSET + 16, v4_key(addr));
      add_prefix(region, root, V4_KEY_OFFSET + 32, v4_key(addr));
      add_prefix(region, root, V4_KEY_OFFSET + 32, v4_key(addr ^ V4_ADDR_W'(1 + rng.below(255))));
      root++;

      // A cluster of /20 to /32 under a /16
      addr = V4_ADDR_W'(rng.next64());
      add_prefix(region, root, V4_KEY_OFFSET + 16, v4_key(addr));
      repeat (24) begin
        int unsigned length = 20 + rng.below(13);
        add_prefix(region, root, V4_KEY_OFFSET + length, v4_key({addr[31:16], 16'(rng.next64())}));
      end
      root++;

      // Scattered /8 to /32
      repeat (30) begin
        add_prefix(region, root, V4_KEY_OFFSET + 8 + rng.below(25), v4_key(V4_ADDR_W'(rng.next64())
                   ));
      end
    endfunction

    // Key of a /48 below a level-7 node
    function trie_key_t slash48_key(trie_key_t base, int unsigned child);
      return (base & length_mask(SLASH48_NODE_LENGTH)) |
          (trie_key_t'(child) << (TRIE_KEY_W - SLASH48_LENGTH));
    endfunction

    // Key of an internal prefix of a level-7 node, by relative length and value
    function trie_key_t slash48_internal_key(trie_key_t base, int unsigned relative,
                                             int unsigned value);
      return (base & length_mask(SLASH48_NODE_LENGTH)) |
          (trie_key_t'(value) << (TRIE_KEY_W - SLASH48_NODE_LENGTH - relative));
    endfunction

    // Fill every internal bit of a level-7 node
    function void add_slash48_internal(int unsigned region, int unsigned root, trie_key_t base);
      for (int unsigned relative = 0; relative < STRIDE; relative++) begin
        for (int unsigned value = 0; value < (1 << relative); value++) begin
          add_prefix(region, root, SLASH48_NODE_LENGTH + relative, slash48_internal_key(
                     base, relative, value));
        end
      end
    endfunction

    // Directed and random level-7 nodes with /48 bits
    function void make_slash48_prefixes(int unsigned region);
      trie_key_t base;

      // A /48 alone
      base = rng.key();
      add_prefix(region, ROOT_SLASH48_ALONE, SLASH48_LENGTH, base);
      root_used[region][ROOT_SLASH48_ALONE] = 1'b1;

      // A /48 under internal /42 to /47 matches on its own path, and one beside them
      base = rng.key();
      for (int unsigned length = SLASH48_NODE_LENGTH; length <= SLASH48_LENGTH; length++) begin
        add_prefix(region, ROOT_SLASH48_INTERNAL, length, base);
      end
      add_prefix(region, ROOT_SLASH48_INTERNAL, SLASH48_LENGTH, slash48_key(
                 base, int'(level_bits(base, SLASH48_LEVEL)) ^ 1));
      add_prefix(region, ROOT_SLASH48_INTERNAL, SLASH48_NODE_LENGTH + 3, slash48_key(
                 base, int'(level_bits(base, SLASH48_LEVEL)) ^ 32));
      root_used[region][ROOT_SLASH48_INTERNAL] = 1'b1;

      // A /48 with a level-8 child below it, and a child with no /48 beside it
      base = rng.key();
      add_prefix(region, ROOT_SLASH48_CHILD, SLASH48_LENGTH, base);
      add_prefix(region, ROOT_SLASH48_CHILD, SLASH48_LENGTH + 2, base);
      add_prefix(region, ROOT_SLASH48_CHILD, SLASH48_LENGTH + STRIDE, base);
      add_prefix(region, ROOT_SLASH48_CHILD, TRIE_KEY_W, base);
      add_prefix(region, ROOT_SLASH48_CHILD, SLASH48_LENGTH + 4, slash48_key(
                 base, int'(level_bits(base, SLASH48_LEVEL)) ^ 7) | ~length_mask(SLASH48_LENGTH));
      add_prefix(region, ROOT_SLASH48_CHILD, SLASH48_NODE_LENGTH + 1, base);
      root_used[region][ROOT_SLASH48_CHILD] = 1'b1;

      // /48 bits at both ends of the bitmap
      base = rng.key();
      add_prefix(region, ROOT_SLASH48_ENDS, SLASH48_LENGTH, slash48_key(base, 0));
      add_prefix(region, ROOT_SLASH48_ENDS, SLASH48_LENGTH, slash48_key(base, SLASH48_BITMAP_W - 1
                 ));
      add_prefix(region, ROOT_SLASH48_ENDS, SLASH48_LENGTH - 1, slash48_key(
                 base, SLASH48_BITMAP_W - 1));
      add_prefix(region, ROOT_SLASH48_ENDS, SLASH48_NODE_LENGTH + 2, slash48_key(base, 0));
      add_prefix(region, ROOT_SLASH48_ENDS, SLASH48_LENGTH + 1, slash48_key(base, 0));
      root_used[region][ROOT_SLASH48_ENDS] = 1'b1;

      // Every /48 bit and every internal bit, so the result array is full
      base = rng.key();
      add_slash48_internal(region, ROOT_SLASH48_FULL, base);
      for (int unsigned child = 0; child < SLASH48_BITMAP_W; child++) begin
        add_prefix(region, ROOT_SLASH48_FULL, SLASH48_LENGTH, slash48_key(base, child));
      end
      add_prefix(region, ROOT_SLASH48_FULL, SLASH48_LENGTH + STRIDE, slash48_key(
                 base, SLASH48_BITMAP_W - 1));
      add_prefix(region, ROOT_SLASH48_FULL, TRIE_KEY_W, slash48_key(base, 0));
      root_used[region][ROOT_SLASH48_FULL] = 1'b1;

      // Random level-7 node images: internal, /48 and child bits drawn independently
      for (int unsigned root = ROOT_SLASH48_RANDOM; root < ROOT_RANDOM_END; root++) begin
        int unsigned nodes = 1 + rng.below(3);
        root_used[region][root] = 1'b1;
        repeat (nodes) begin
          int unsigned internal_percent = rng.below(101);
          int unsigned slash48_percent = rng.below(101);
          int unsigned child_percent = rng.below(40);
          base = rng.key();
          for (int unsigned relative = 0; relative < STRIDE; relative++) begin
            for (int unsigned value = 0; value < (1 << relative); value++) begin
              if (rng.chance(internal_percent)) begin
                add_prefix(region, root, SLASH48_NODE_LENGTH + relative, slash48_internal_key(
                           base, relative, value));
              end
            end
          end
          for (int unsigned child = 0; child < SLASH48_BITMAP_W; child++) begin
            if (rng.chance(slash48_percent)) begin
              add_prefix(region, root, SLASH48_LENGTH, slash48_key(base, child));
            end
            if (rng.chance(child_percent)) begin
              add_prefix(region, root, SLASH48_LENGTH + 1 + rng.below(TRIE_KEY_W - SLASH48_LENGTH),
                         slash48_key(base, child) | (rng.key() & ~length_mask(SLASH48_LENGTH)));
            end
          end
        end
      end
    endfunction

    // Longest match by a plain scan
    function void model_lookup(int unsigned region, int unsigned root, bit root_valid,
                               trie_key_t key, output bit hit, output int unsigned length,
                               output next_hop_t next_hop);
      int unsigned hidden_level;
      hit = 1'b0;
      length = 0;
      next_hop = '0;
      if (!root_valid) begin
        return;
      end

      // A key that reaches the corrupted row sees only the prefixes of the levels above it
      hidden_level = LEVELS;
      if (root >= ROOT_BAD_FIRST) begin
        trie_key_t above = length_mask(STRIDE * bad_level(root));
        if ((key & above) == (bad_base[region][root] & above)) begin
          hidden_level = bad_level(root);
        end
      end
      foreach (prefixes[region][root][i]) begin
        prefix_t prefix = prefixes[region][root][i];
        if (prefix_level(prefix.length) >= hidden_level) begin
          continue;
        end
        if ((key & length_mask(
                prefix.length
            )) == prefix.value && (!hit || prefix.length > length)) begin
          hit = 1'b1;
          length = prefix.length;
          next_hop = prefix.next_hop;
        end
      end
    endfunction

    // Follow the rows written for a region and list the levels a walk reads
    function bit [LEVELS-1:0] planned_reads(int unsigned region, int unsigned root, bit root_valid,
                                            trie_key_t key, bit hit, int unsigned length);
      tb_trie_builder              builder = builders[region];
      tb_node                      node;
      bit             [LEVELS-1:0] reads = '0;
      if (!root_valid) begin
        return reads;
      end
      node = builder.nodes[builder.node_id(root, 0, '0)];
      forever begin
        int unsigned level = node.level;
        reads[level] = 1'b1;
        if (root >= ROOT_BAD_FIRST && level == bad_level(root)) begin
          bad_walks[root]++;
          break;
        end
        if (node.is_skip) begin
          int unsigned differs = node.skip_levels;
          for (int unsigned group = 0; group < node.skip_levels; group++) begin
            if (level_bits(
                    key, level + group
                ) != node.skip_key[SKIP_KEY_W-1-STRIDE*group-:STRIDE]) begin
              differs = group;
              break;
            end
          end
          skip_walks[level][node.skip_levels][differs]++;
          if (level == SLASH48_LEVEL) begin
            skip_level7_walks++;
          end
          if (root >= ROOT_V4_FIRST) begin
            skip_v4_walks++;
          end
          if (differs < node.skip_levels) begin
            skip_mismatches++;
            if (hit) begin
              skip_mismatch_hits++;
              if (length == SLASH48_LENGTH) begin
                slash48_over_skip_hits++;
              end
            end
            break;
          end
          skip_matches++;
          node = node.target;
        end else begin
          bit [STRIDE-1:0] child = level_bits(key, level);
          if (level + 1 >= LEVELS || !node.ext_bitmap[child]) begin
            break;
          end
          node = builder.child_node(node, child);
        end
      end
      return reads;
    endfunction

    // Write one level's node list through its update port
    task automatic write_level(int unsigned level, node_write_t writes[$]);
      node_vif_t port = node_vif[level];
      @(negedge tb.clk);
      foreach (writes[i]) begin
        int unsigned wait_cycles = 0;
        port.req   = 1'b1;
        port.we    = 1'b1;
        port.addr  = NODE_ADDR_W'(writes[i].addr);
        port.wdata = writes[i].word;
        do begin
          @(negedge tb.clk);
          wait_cycles++;
        end while (!tb.ack_seen[level]);
        if (wait_cycles > max_grant_wait) begin
          max_grant_wait = wait_cycles;
        end
        if (wait_cycles > SLOT_PERIOD) begin
          fail($sformatf("level %0d grant took %0d cycles", level, wait_cycles));
        end
      end
      port.req = 1'b0;
      port.we  = 1'b0;
    endtask

    // Build a region and write it on every level in parallel
    task automatic build_region(int unsigned region, int unsigned round);
      tb_trie_builder builder;
      make_prefixes(region, round);
      builder = new(rng);
      builder.compress_root[ROOT_PLAIN] = 1'b0;
      for (int unsigned root = 0; root < MAX_ROOTS; root++) begin
        if (root_used[region][root]) begin
          builder.add_root(root);
        end
        foreach (prefixes[region][root][i]) begin
          builder.add(prefixes[region][root][i]);
        end
      end
      builder.compress();
      builder.layout(region);
      builders[region]  = builder;
      root_addr[region] = builder.root_addr;
      results[region]   = builder.results;

      fork
        begin
          for (int unsigned level = 0; level < LEVELS; level++) begin
            automatic int unsigned level_copy = level;
            automatic node_write_t writes[$] = builder.node_writes[level];
            fork
              write_level(level_copy, writes);
            join_none
          end
          wait fork;
        end
      join

      begin
        int unsigned count = 0;
        for (int unsigned root = 0; root < MAX_ROOTS; root++) begin
          count += prefixes[region][root].size();
        end
        $display("  region %0d built: %0d prefixes, %0d nodes, %0d results", region, count,
                 builder.node_count, builder.results.size());
        $display("  largest result arrays at levels 7 and 10: %0d and %0d",
                 builder.largest_array[SLASH48_LEVEL], builder.largest_array[LEVELS-1]);
        $write("  skip rows at levels 1 to 9:");
        for (int unsigned level = SKIP_FIRST_LEVEL; level <= SKIP_LAST_LEVEL; level++) begin
          $write(" %0d", builder.skip_rows[level]);
        end
        $write("\n");
      end
    endtask

    // Pick a key near a prefix, at its ends, beside it or at random
    function trie_key_t draw_key(int unsigned region, int unsigned root);
      trie_key_t   key = rng.key();
      int unsigned size = prefixes[region][root].size();
      int unsigned choice = rng.below(100);

      // Follow a directed chain to a stride boundary, then leave it at random
      if (root >= ROOT_SKIP_FIRST && root <= ROOT_SKIP_SLASH48 && choice < 60) begin
        int unsigned keep;
        if (root == ROOT_SKIP_SLASH48) begin
          keep = SLASH48_LENGTH + STRIDE * rng.below(4);
        end else begin
          skip_case_t chain = skip_case(root - ROOT_SKIP_FIRST);
          keep = STRIDE * (chain.level + rng.below(chain.levels + 1));
        end
        return (skip_base[region][root] & length_mask(keep)) | (key & ~length_mask(keep));
      end

      // Follow a corrupted root's path to some depth, then leave it
      if (root >= ROOT_BAD_FIRST && choice < 50) begin
        trie_key_t keep = length_mask(rng.below(TRIE_KEY_W + 1));
        return (bad_base[region][root] & keep) | (key & ~keep);
      end

      if (size > 0 && choice < 80) begin
        prefix_t   prefix = prefixes[region][root][rng.below(size)];
        trie_key_t mask = length_mask(prefix.length);
        if (choice < 30) begin
          key = prefix.value | (key & ~mask);
        end else if (choice < 45) begin
          key = prefix.value;
        end else if (choice < 60) begin
          key = prefix.value | ~mask;
        end else if (prefix.length > 0) begin
          key = prefix.value | (key & ~mask);
          key[TRIE_KEY_W-prefix.length] = ~key[TRIE_KEY_W-prefix.length];
        end
      end
      if (root >= ROOT_V4_FIRST) begin
        key &= v4_key('1);
      end
      return key;
    endfunction

    // Drive walks at up to five of six cycles, with an optional reset pulse
    task automatic drive_walks(int unsigned region, int unsigned count, int signed reset_at);
      int unsigned issued = 0;
      bit after_reset = 1'b0;
      while (issued < count) begin
        @(negedge tb.clk);
        tb.key_valid = 1'b0;
        if (reset_at >= 0 && issued == reset_at) begin
          int unsigned hold = 1 + rng.below(8);
          reset_at = -1;
          $display("  reset for %0d cycles after %0d walks", hold, issued);
          tb.rst_n = 1'b0;
          @(negedge tb.clk);
          pending.delete();
          read_plan.delete();
          repeat (hold) @(negedge tb.clk);
          tb.rst_n = 1'b1;
          after_reset = 1'b1;
        end
        if (tb.phase != GAP_PHASE && (after_reset || rng.chance(90))) begin
          expect_t entry;
          bit [LEVELS-1:0] reads;
          int unsigned root = rng.below(MAX_ROOTS);
          bit root_valid = root_used[region][root] && rng.chance(95);
          entry.cycle = tb.cycle;
          entry.root = root;
          entry.root_valid = root_valid;
          entry.key = draw_key(region, root);
          model_lookup(region, root, root_valid, entry.key, entry.hit, entry.length,
                       entry.next_hop);
          reads = planned_reads(region, root, root_valid, entry.key, entry.hit, entry.length);
          for (int unsigned level = 0; level < LEVELS; level++) begin
            if (reads[level]) begin
              read_plan[tb.cycle+OFS_LEVEL0+LEVEL_CYCLES*level][level] = 1'b1;
            end
          end
          if (!root_valid) begin
            rootless++;
          end else if (!entry.hit) begin
            misses++;
          end else begin
            hits_by_level[entry.length/STRIDE]++;
            if (entry.length == SLASH48_LENGTH) begin
              slash48_hits++;
              if (root == ROOT_SLASH48_FULL) begin
                full_array_hits++;
              end
            end
          end
          tb.key_valid = 1'b1;
          tb.root_valid = root_valid;
          tb.root_ptr = root_valid ? ROOT_PTR_W'(root_addr[region][root])
              : ROOT_PTR_W'(rng.next64());
          tb.trie_key = entry.key;
          pending.push_back(entry);
          issued++;
          after_reset = 1'b0;
        end
      end
      @(negedge tb.clk);
      tb.key_valid = 1'b0;
    endtask

    // Compare every best match with the model
    task automatic monitor();
      forever begin
        @(negedge tb.clk);
        if (stop_monitor) begin
          break;
        end

        // Check node reads against the walk depth
        if (tb.rst_n) begin
          bit [LEVELS-1:0] planned = '0;
          if (read_plan.exists(tb.cycle)) begin
            planned = read_plan[tb.cycle];
            read_plan.delete(tb.cycle);
          end
          if (tb.read_en != planned) begin
            fail($sformatf("node reads %b, expected %b", tb.read_en, planned));
          end
        end

        if (tb.best_valid) begin
          expect_t entry;
          if (pending.size() == 0) begin
            fail("best match with no walk in flight");
            continue;
          end
          entry = pending.pop_front();
          if (tb.cycle - entry.cycle != OFS_RESULT) begin
            fail($sformatf("latency %0d, expected %0d", tb.cycle - entry.cycle, OFS_RESULT));
          end else if (tb.best_hit != entry.hit) begin
            fail($sformatf(
                 "root %0d key %h: hit %0d, expected %0d (length %0d)",
                 entry.root,
                 entry.key,
                 tb.best_hit,
                 entry.hit,
                 entry.length
                 ));
          end else if (entry.hit && !results[check_region].exists(int'(tb.best_ptr))) begin
            fail($sformatf(
                 "root %0d key %h: pointer %h outside the result arrays",
                 entry.root,
                 entry.key,
                 tb.best_ptr
                 ));
          end else if (entry.hit && results[check_region][int'(tb.best_ptr)] != entry.next_hop)
          begin
            fail($sformatf(
                 "root %0d key %h: next hop %0d, expected %0d (length %0d)",
                 entry.root,
                 entry.key,
                 results[check_region][int'(tb.best_ptr)],
                 entry.next_hop,
                 entry.length
                 ));
          end else begin
            passed++;
          end
        end
      end
    endtask

    // Wait for the walks in flight to leave
    task automatic drain();
      int unsigned idle = 0;
      while (pending.size() > 0 && idle < 2 * OFS_RESULT) begin
        @(negedge tb.clk);
        idle++;
      end
      if (pending.size() > 0) begin
        fail($sformatf("%0d walks never returned", pending.size()));
        pending.delete();
      end
    endtask

    // Count skip row walks, and fail on a chain level, length or group that no walk reached
    function void report_skips();
      int unsigned missing = 0;
      $display("skip rows walked: %0d matched, %0d mismatched, %0d at level 7, %0d on IPv4 roots",
               skip_matches, skip_mismatches, skip_level7_walks, skip_v4_walks);
      $display("mismatches where a match from above stands: %0d, of them a /48: %0d",
               skip_mismatch_hits, slash48_over_skip_hits);
      for (int unsigned level = SKIP_FIRST_LEVEL; level <= SKIP_LAST_LEVEL; level++) begin
        for (int unsigned levels = 1; level + levels < LEVELS; levels++) begin
          for (int unsigned group = 0; group <= levels; group++) begin
            if (skip_walks[level][levels][group] == 0) begin
              missing++;
              if (missing <= REPORT_LIMIT) begin
                $display("no walk met a level-%0d skip row of %0d levels %s %0d", level, levels,
                         (group == levels) ? "matching all" : "first differing at group",
                         (group == levels) ? levels : group);
              end
            end
          end
        end
      end
      if (missing > 0) begin
        fail($sformatf("%0d skip row cases were never walked", missing));
      end else begin
        $display("every skip length at every level walked, matching and differing at every group");
        passed++;
      end
      if (slash48_over_skip_hits == 0) begin
        fail("no /48 match stood over a skip row mismatch");
      end
      if (skip_level7_walks == 0 || skip_v4_walks == 0) begin
        fail("no walk met a level-7 skip row or an IPv4 chain");
      end

      // Every corrupted row must have ended some walks
      missing = 0;
      for (int unsigned root = ROOT_BAD_FIRST; root < MAX_ROOTS; root++) begin
        if (bad_walks[root] == 0) begin
          missing++;
          $display("no walk met the level-%0d row of %0d levels", bad_level(root), bad_count(root));
        end
      end
      if (missing > 0) begin
        fail($sformatf("%0d corrupted rows were never walked", missing));
      end else begin
        $display("walks ended at a corrupted row of zero levels and of a chain past level 10, at every level");
        passed++;
      end
    endfunction

    task automatic run();
      tb.key_valid = 1'b0;
      tb.rst_n = 1'b0;
      repeat (10) @(negedge tb.clk);
      tb.rst_n = 1'b1;
      stop_monitor = 1'b0;
      fork
        monitor();
      join_none

      $display("round 0: building region 0 with no traffic");
      build_region(0, 0);

      // Walk one region while the next round is written into the other
      for (int unsigned round = 0; round < rounds; round++) begin
        int unsigned region = round % REGIONS;
        int unsigned failed_before = failed;
        int unsigned passed_before = passed;
        check_region = region;
        $display("round %0d: %0d walks on region %0d", round, walks, region);
        fork
          drive_walks(region, walks, -1);
          if (round + 1 < rounds) begin
            build_region((round + 1) % REGIONS, round + 1);
          end
        join
        drain();
        $display("round %0d: %0d passed, %0d failed", round, passed - passed_before,
                 failed - failed_before);
      end

      // Reset in mid-traffic, then walk again from the first cycle
      begin
        int unsigned region = (rounds - 1) % REGIONS;
        int unsigned passed_before = passed;
        int unsigned failed_before = failed;
        check_region = region;
        $display("reset round: %0d walks on region %0d", walks, region);
        drive_walks(region, walks, int'(walks / 2));
        drain();
        $display("reset round: %0d passed, %0d failed", passed - passed_before,
                 failed - failed_before);
      end

      stop_monitor = 1'b1;
      @(negedge tb.clk);
      $display("longest update grant wait: %0d cycles", max_grant_wait);
      $display("walks without a root: %0d, misses: %0d", rootless, misses);
      for (int unsigned level = 0; level < LEVELS; level++) begin
        $display("hits on lengths %0d to %0d: %0d", STRIDE * level, STRIDE * level + STRIDE - 1,
                 hits_by_level[level]);
      end
      $display("hits on length %0d: %0d", TRIE_KEY_W, hits_by_level[LEVELS]);
      $display("hits on a level-7 /48: %0d, of them in the full 127-entry array: %0d",
               slash48_hits, full_array_hits);
      report_skips();
    endtask
  endclass

endpackage

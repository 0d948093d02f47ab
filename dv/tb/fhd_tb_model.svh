// Reference model

typedef struct {
  bit         v6;
  bit [9:0]   vrf;
  int         length;
  bit [127:0] prefix;
  bit [19:0]  next_hop;
  int         born;
  int         died;
} route_entry;

typedef struct {
  bit [9:0]   vrf;
  bit [127:0] addr;
  bit [19:0]  next_hop;
  int         born;
  int         died;
} host_entry;

typedef struct {
  acl_rule rule;
  int      born;
  int      died;
} rule_entry;

typedef struct {
  int      version;
  bit      configured;
  bit      v6;
  acl_mask mask;
} tuple_state;

typedef struct {
  int        version;
  bit        dport;
  bit [15:0] low;
  bit [15:0] high;
} range_state;

localparam int Forever = 32'h7fff_ffff;

// Pool sizes and block size classes
`ifdef FHD_REDUCED
localparam int PoolWords[PoolCount] = '{
    512, 512, 512, 512, 512, 512, 512, 512, 512, 512, 512, 2048
};
`else
localparam int PoolWords[PoolCount] = '{
    2048,
    6100,
    11300,
    27200,
    30600,
    15400,
    13000,
    9900,
    1900,
    3500,
    2550,
    350000
};
`endif
localparam int ClassCount = 22;
localparam int SizeClasses[ClassCount] = '{
    1,
    2,
    3,
    4,
    5,
    6,
    7,
    8,
    9,
    11,
    13,
    16,
    19,
    23,
    28,
    35,
    43,
    53,
    66,
    82,
    102,
    127
};
localparam int ResultPool = 11;
localparam int TrieKeyBits = 66;
localparam int TrieStride = 6;
localparam int TrieLevels = 11;
localparam int Slash48Length = 48;
localparam int Slash48Level = 7;

localparam int TrieSkipMax = 9;

// Node of the plain trie: family, VRF, level and the key bits above it
typedef bit [74:0] trie_node_id;

// Block of one array that a command takes or frees
typedef struct {
  int pool;
  int entries;
} trie_block;

// Where a command met a skip row: none, or the split and merge positions
typedef enum int {
  SkipSplitNone = 0,
  SkipSplitOwn = 1,
  SkipSplitMiddle = 2,
  SkipSplitLast = 3,
  SkipSplitInside = 4
} skip_split_e;

typedef enum int {
  SkipMergeNone = 0,
  SkipMergeNeither = 1,
  SkipMergeAbove = 2,
  SkipMergeBelow = 3,
  SkipMergeBoth = 4
} skip_merge_e;

// Canonical trie of a route set. The plain trie has a node wherever a route lies below, and
// the canonical arrays follow from it: a node other than a level-0 root with no prefix, no /48
// bit and exactly one child is a link, every maximal chain of links is one skip row in its
// parent's child array, and the regular node below a chain sits in a one-row block of its own
// level's pool. A command takes a new block for every array it changes and frees the old one.
class fhd_trie_shape;
  int subtree[trie_node_id];
  int results[trie_node_id];
  bit [63:0] child_bits[trie_node_id];

  // Blocks and skip row change of the last insert or remove
  trie_block taken[$];
  trie_block freed[$];
  skip_split_e last_split;
  skip_merge_e last_merge;

  // Trie key and length, IPv4 placed at offset 5
  static function bit [65:0] trie_key(bit v6, bit [127:0] prefix);
    if (v6) return prefix[127:62];
    return {5'b0, prefix[31:0], 29'b0};
  endfunction

  static function int trie_length(bit v6, int length);
    return v6 ? length : length + 5;
  endfunction

  // A /48 sits in the /48 bitmap of its level-7 node, never in level 8
  static function int trie_level(bit v6, int length);
    int t = trie_length(v6, length);
    if (v6 && length == Slash48Length) return Slash48Level;
    return (t >= TrieKeyBits) ? TrieLevels - 1 : t / TrieStride;
  endfunction

  static function trie_node_id node_id(bit v6, bit [9:0] vrf, int level, bit [65:0] trie);
    bit [65:0] path = trie >> (TrieKeyBits - TrieStride * level);
    return {v6, vrf, 4'(level), path[59:0]};
  endfunction

  static function int level_of(trie_node_id id);
    return int'(id[63:60]);
  endfunction

  static function trie_node_id parent_of(trie_node_id id);
    bit [59:0] path = id[59:0] >> TrieStride;
    return {id[74:64], 4'(level_of(id) - 1), path};
  endfunction

  static function trie_node_id child_of(trie_node_id id, int index);
    bit [59:0] path = (id[59:0] << TrieStride) | 60'(index);
    return {id[74:64], 4'(level_of(id) + 1), path};
  endfunction

  static function int class_index(int entries);
    foreach (SizeClasses[i]) if (SizeClasses[i] >= entries) return i;
    return ClassCount - 1;
  endfunction

  static function int class_words(int entries);
    return (entries == 0) ? 0 : SizeClasses[class_index(entries)];
  endfunction

  // Nodes from the root to the level that holds the route
  static function int route_path(bit v6, bit [9:0] vrf, int length, bit [127:0] prefix,
                                 output trie_node_id path[TrieLevels]);
    bit [65:0] trie = trie_key(v6, prefix);
    foreach (path[l]) path[l] = node_id(v6, vrf, l, trie);
    return trie_level(v6, length);
  endfunction

  function int child_count(trie_node_id id);
    return child_bits.exists(id) ? $countones(child_bits[id]) : 0;
  endfunction

  // Index of the lowest child, for a node with one child
  function int only_child(trie_node_id id);
    for (int c = 0; c < 64; c++) if (child_bits[id][c]) return c;
    return -1;
  endfunction

  // A link of a chain: not a root, no prefix of any kind, exactly one child
  function bit is_link(trie_node_id id);
    int level = level_of(id);
    if (!subtree.exists(id)) return 1'b0;
    if (level < 1 || level > TrieSkipMax) return 1'b0;
    return results[id] == 0 && child_count(id) == 1;
  endfunction

  // Top level of the chain holding a link
  function int chain_top(trie_node_id id);
    while (is_link(parent_of(id))) id = parent_of(id);
    return level_of(id);
  endfunction

  // Level of the regular node below the chain holding a link
  function int chain_target(trie_node_id id);
    while (is_link(id)) id = child_of(id, only_child(id));
    return level_of(id);
  endfunction

  // Entries of a node's child array, 0 where it has none or a chain folds it away
  function int child_entries(trie_node_id id);
    int count = child_count(id);
    if (count == 0) return 0;
    if (is_link(id) && is_link(child_of(id, only_child(id)))) return 0;
    return count;
  endfunction

  // Arrays that the nodes of one path own: the root word, results and child arrays
  function void path_arrays(trie_node_id path[TrieLevels], int leaf, output bit root,
                            output int result_entries[TrieLevels], output int children[TrieLevels]);
    root = subtree.exists(path[0]);
    foreach (children[l]) begin
      result_entries[l] = 0;
      children[l] = 0;
      if (l > leaf || !subtree.exists(path[l])) continue;
      result_entries[l] = results[path[l]];
      children[l] = child_entries(path[l]);
    end
  endfunction

  // Plain trie: add or take away one route along its path
  function void grow(trie_node_id path[TrieLevels], int leaf);
    for (int l = 0; l <= leaf; l++) begin
      if (!subtree.exists(path[l])) begin
        subtree[path[l]] = 0;
        results[path[l]] = 0;
        child_bits[path[l]] = '0;
        if (l > 0) child_bits[path[l-1]][path[l][5:0]] = 1'b1;
      end
      subtree[path[l]]++;
    end
    results[path[leaf]]++;
  endfunction

  function void shrink(trie_node_id path[TrieLevels], int leaf);
    results[path[leaf]]--;
    for (int l = leaf; l >= 0; l--) begin
      subtree[path[l]]--;
      if (subtree[path[l]] > 0) continue;
      subtree.delete(path[l]);
      results.delete(path[l]);
      child_bits.delete(path[l]);
      if (l > 0) child_bits[path[l-1]][path[l][5:0]] = 1'b0;
    end
  endfunction

  // Blocks from the arrays of a path before and after a command
  function void compare(bit root_before, bit root_after, int results_before[TrieLevels],
                        int results_after[TrieLevels], int children_before[TrieLevels],
                        int children_after[TrieLevels]);
    taken.delete();
    freed.delete();
    if (root_after && !root_before) taken.push_back('{0, 1});
    if (root_before && !root_after) freed.push_back('{0, 1});
    for (int l = 0; l < TrieLevels; l++) begin
      if (results_after[l] != results_before[l]) begin
        if (results_after[l] > 0) taken.push_back('{ResultPool, results_after[l]});
        if (results_before[l] > 0) freed.push_back('{ResultPool, results_before[l]});
      end
      if (children_after[l] != children_before[l]) begin
        if (children_after[l] > 0) taken.push_back('{l + 1, children_after[l]});
        if (children_before[l] > 0) freed.push_back('{l + 1, children_before[l]});
      end
    end
  endfunction

  // Add a route that is not present, with the blocks it takes and frees
  function void insert_route(bit v6, bit [9:0] vrf, int length, bit [127:0] prefix);
    trie_node_id path[TrieLevels];
    int leaf = route_path(v6, vrf, length, prefix, path);
    int deepest = -1;
    bit root[2];
    int result_entries[2][TrieLevels];
    int children[2][TrieLevels];

    // Classify the split from the trie before the insert
    last_split = SkipSplitNone;
    last_merge = SkipMergeNone;
    for (int l = 0; l <= leaf; l++) if (subtree.exists(path[l])) deepest = l;
    if (deepest >= 0 && is_link(path[deepest])) begin
      if (deepest == leaf) last_split = SkipSplitInside;
      else if (deepest == chain_top(path[deepest])) last_split = SkipSplitOwn;
      else if (deepest == chain_target(path[deepest]) - 1) last_split = SkipSplitLast;
      else last_split = SkipSplitMiddle;
    end

    path_arrays(path, leaf, root[0], result_entries[0], children[0]);
    grow(path, leaf);
    path_arrays(path, leaf, root[1], result_entries[1], children[1]);
    compare(root[0], root[1], result_entries[0], result_entries[1], children[0], children[1]);
  endfunction

  // Blocks an insert would take, with the trie left as it was
  function void plan_insert(bit v6, bit [9:0] vrf, int length, bit [127:0] prefix);
    trie_node_id path[TrieLevels];
    int leaf = route_path(v6, vrf, length, prefix, path);
    insert_route(v6, vrf, length, prefix);
    shrink(path, leaf);
  endfunction

  // Take away a present route, with the blocks it takes and frees
  function void remove_route(bit v6, bit [9:0] vrf, int length, bit [127:0] prefix);
    trie_node_id path[TrieLevels];
    int leaf = route_path(v6, vrf, length, prefix, path);
    int surviving = -1;
    bit root[2];
    int result_entries[2][TrieLevels];
    int children[2][TrieLevels];
    last_split = SkipSplitNone;
    last_merge = SkipMergeNone;
    path_arrays(path, leaf, root[0], result_entries[0], children[0]);
    shrink(path, leaf);
    path_arrays(path, leaf, root[1], result_entries[1], children[1]);
    compare(root[0], root[1], result_entries[0], result_entries[1], children[0], children[1]);

    // Classify the merge from the trie after the delete
    for (int l = 0; l <= leaf; l++) if (subtree.exists(path[l])) surviving = l;
    if (surviving >= 0 && is_link(path[surviving])) begin
      bit above = is_link(parent_of(path[surviving]));
      bit below = is_link(child_of(path[surviving], only_child(path[surviving])));
      if (above && below) last_merge = SkipMergeBoth;
      else if (above) last_merge = SkipMergeAbove;
      else if (below) last_merge = SkipMergeBelow;
      else last_merge = SkipMergeNeither;
    end
  endfunction

  // Words per pool of the whole canonical trie, and its skip rows by length in levels
  function void shape_words(output longint words[PoolCount], output int skips[TrieSkipMax + 1]);
    foreach (words[p]) words[p] = 0;
    foreach (skips[m]) skips[m] = 0;
    foreach (subtree[id]) begin
      int level = level_of(id);
      if (is_link(id)) begin
        if (!is_link(parent_of(id))) skips[chain_target(id)-level]++;
        continue;
      end
      if (level == 0) words[0]++;
      else if (level >= 2 && is_link(parent_of(id))) words[level]++;
      words[ResultPool] += class_words(results[id]);
      if (level < TrieLevels - 1) words[level+1] += class_words(child_entries(id));
    end
  endfunction
endclass

class fhd_model;
  // Versioned tables, version n is the state after command n
  route_entry routes[int][$];
  host_entry hosts[int][$];
  rule_entry rules[$];
  tuple_state tuple_history[TupleCount][$];
  range_state range_history[RangeCount][$];
  bit changed[$];
  int version;

  // Node rows that a test has overwritten through the testbench's memory backdoor, each with
  // the trie path that leads to it. Every route stored at that level or deeper under the path is
  // out of reach: lookups end above it and route commands that walk to it complete BAD_ROW.
  typedef struct {
    bit v6;
    bit [9:0] vrf;
    int level;
    bit [65:0] path;
  } planted_row;
  planted_row planted[$];

  // Occupancy after the latest version
  int routes_v4;
  int routes_v6;
  int host_routes;
  int acl_rules;

  function new();
    reset();
  endfunction

  function void reset();
    tuple_state empty_tuple;
    range_state empty_range;
    routes.delete();
    planted.delete();
    hosts.delete();
    rules.delete();
    changed.delete();
    changed.push_back(1'b0);
    version = 0;
    routes_v4 = 0;
    routes_v6 = 0;
    host_routes = 0;
    acl_rules = 0;
    empty_tuple = '{default: 0};
    empty_range = '{default: 0};
    for (int t = 0; t < TupleCount; t++) begin
      tuple_history[t].delete();
      tuple_history[t].push_back(empty_tuple);
    end
    for (int i = 0; i < RangeCount; i++) begin
      range_history[i].delete();
      range_history[i].push_back(empty_range);
    end
  endfunction

  // Address helpers
  static function bit [127:0] prefix_mask(bit v6, int length);
    bit [127:0] m;
    if (length <= 0) return '0;
    if (v6) begin
      m = '1;
      return m << (128 - length);
    end
    m = '0;
    m[31:0] = 32'hffff_ffff << (32 - length);
    return m;
  endfunction

  static function bit [127:0] family_addr(bit v6, bit [127:0] addr);
    return v6 ? addr : {96'h0, addr[31:0]};
  endfunction

  static function int route_key(bit v6, bit [9:0] vrf);
    return (v6 ? 1024 : 0) + int'(vrf);
  endfunction

  static function bit alive(int born, int died, int at);
    return born <= at && at < died;
  endfunction

  // Mask a rule key with a tuple mask
  static function acl_rule mask_rule(acl_rule r, acl_mask m, bit v6);
    acl_rule masked = r;
    masked.vrf   = r.vrf & m.vrf;
    masked.src   = family_addr(v6, r.src & m.src);
    masked.dst   = family_addr(v6, r.dst & m.dst);
    masked.proto = r.proto & m.proto;
    masked.sport = r.sport & m.sport;
    masked.dport = r.dport & m.dport;
    masked.dscp  = r.dscp & m.dscp;
    if (!masked.range0_used) masked.range0_index = '0;
    if (!masked.range1_used) masked.range1_index = '0;
    return masked;
  endfunction

  static function bit same_identity(acl_rule a, acl_rule b);
    return a.tuple == b.tuple && a.vrf == b.vrf && a.src == b.src && a.dst == b.dst &&
        a.proto == b.proto && a.sport == b.sport && a.dport == b.dport && a.dscp == b.dscp &&
        {a.range0_used, a.range0_index} == {b.range0_used, b.range0_index} &&
        {a.range1_used, a.range1_index} == {b.range1_used, b.range1_index};
  endfunction

  // Versioned state of tuples and range checkers
  function tuple_state tuple_at(int t, int at);
    for (int i = tuple_history[t].size() - 1; i >= 0; i--)
    if (tuple_history[t][i].version <= at) return tuple_history[t][i];
    return tuple_history[t][0];
  endfunction

  function range_state range_at(int index, int at);
    for (int i = range_history[index].size() - 1; i >= 0; i--)
    if (range_history[index][i].version <= at) return range_history[index][i];
    return range_history[index][0];
  endfunction

  // Find live entries in the latest version
  function int find_route(bit v6, bit [9:0] vrf, int length, bit [127:0] addr);
    int key = route_key(v6, vrf);
    bit [127:0] prefix = addr & prefix_mask(v6, length);
    if (!routes.exists(key)) return -1;
    foreach (routes[key][i])
    if (routes[key][i].died == Forever && routes[key][i].length == length &&
        routes[key][i].prefix == prefix)
      return i;
    return -1;
  endfunction

  function int find_host(bit [9:0] vrf, bit [127:0] addr);
    if (!hosts.exists(int'(vrf))) return -1;
    foreach (hosts[int'(vrf)][i])
    if (hosts[int'(vrf)][i].died == Forever && hosts[int'(vrf)][i].addr == addr) return i;
    return -1;
  endfunction

  function int find_rule(acl_rule masked);
    foreach (rules[i])
    if (rules[i].died == Forever && same_identity(rules[i].rule, masked)) return i;
    return -1;
  endfunction

  function bit tuple_has_rule(int t);
    foreach (rules[i]) if (rules[i].died == Forever && rules[i].rule.tuple == t) return 1'b1;
    return 1'b0;
  endfunction

  function bit tuple_is_partner(int t);
    tuple_state partner;
    if (t % 2 == 0) return 1'b0;
    partner = tuple_at(t - 1, version);
    return partner.configured && partner.v6;
  endfunction

  function int acl_tuple_status(acl_rule r);
    tuple_state state = tuple_at(r.tuple, version);
    if (tuple_is_partner(r.tuple)) return StatusBadTuple;
    if (!state.configured || state.v6 != r.v6) return StatusBadTuple;
    return StatusOk;
  endfunction

  function acl_rule stored_rule(acl_rule r);
    tuple_state state = tuple_at(r.tuple, version);
    return mask_rule(r, state.mask, state.v6);
  endfunction

  // Predict the status of a command against the latest version
  function int predict(fhd_command c);
    int status;
    if (!c.known_opcode()) return StatusBadOpcode;
    if (!c.well_formed()) return StatusBadLength;
    case (c.opcode)
      OpNop: return StatusOk;
      OpRouteInsert, OpRouteReplace, OpRouteDelete: begin
        if (c.prefix_length > (c.v6 ? MaxLenV6 : MaxLenV4)) return StatusBadLength;
        if (under_planted(c.v6, c.vrf, c.prefix_length, c.addr)) return StatusBadRow;
        if (c.opcode == OpRouteDelete && merges_planted(c)) return StatusBadRow;
        if (find_route(c.v6, c.vrf, c.prefix_length, c.addr) >= 0)
          return (c.opcode == OpRouteInsert) ? StatusExists : StatusOk;
        return (c.opcode == OpRouteInsert) ? StatusOk : StatusNotFound;
      end
      OpHostInsert, OpHostReplace, OpHostDelete: begin
        if (find_host(c.vrf, c.addr) >= 0)
          return (c.opcode == OpHostInsert) ? StatusExists : StatusOk;
        return (c.opcode == OpHostInsert) ? StatusOk : StatusNotFound;
      end
      OpAclInsert, OpAclDelete: begin
        status = acl_tuple_status(c.rule);
        if (status != StatusOk) return status;
        if (find_rule(stored_rule(c.rule)) >= 0)
          return (c.opcode == OpAclInsert) ? StatusExists : StatusOk;
        return (c.opcode == OpAclInsert) ? StatusOk : StatusNotFound;
      end
      OpTupleMask: begin
        if (c.enable && c.v6 && (c.tuple % 2 == 1)) return StatusBadTuple;
        if (tuple_is_partner(c.tuple)) return StatusBadTuple;
        if (tuple_has_rule(c.tuple)) return StatusTupleBusy;
        if (c.enable && c.v6) begin
          tuple_state partner = tuple_at(c.tuple + 1, version);
          if (partner.configured || tuple_has_rule(c.tuple + 1)) return StatusTupleBusy;
        end
        return StatusOk;
      end
      OpRangeWrite: return StatusOk;
      default: return StatusBadOpcode;
    endcase
  endfunction

  // A route stored at or below a planted row's level on the path that leads to the row
  function bit under_planted(bit v6, bit [9:0] vrf, int length, bit [127:0] addr);
    bit [65:0] trie = trie_key(v6, family_addr(v6, addr));
    int stored = trie_level(v6, length);
    foreach (planted[i]) begin
      bit [65:0] above = (planted[i].level == 0) ? '0 : ~66'h0 << (66 - 6 * planted[i].level);
      bit same_table = planted[i].v6 == v6 && planted[i].vrf == vrf;
      if (same_table && stored >= planted[i].level && (trie & above) == (planted[i].path & above))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A delete that leaves its node with no prefix and one child, a planted row just below it, so
  // that joining the chain would read the row. Roots and level-10 nodes never join a chain.
  function bit merges_planted(fhd_command c);
    int key = route_key(c.v6, c.vrf);
    int level = trie_level(c.v6, c.prefix_length);
    bit [65:0] trie = trie_key(c.v6, family_addr(c.v6, c.addr));
    bit [65:0] node = (level == 0) ? '0 : ~66'h0 << (66 - 6 * level);
    bit [65:0] own = trie & trie_key(c.v6, prefix_mask(c.v6, c.prefix_length));
    if (level == 0 || level >= 10 || !routes.exists(key)) return 1'b0;
    if (find_route(c.v6, c.vrf, c.prefix_length, c.addr) < 0) return 1'b0;
    foreach (planted[p]) begin
      bit only_planted = 1'b1;
      if (planted[p].v6 != c.v6 || planted[p].vrf != c.vrf || planted[p].level != level + 1 ||
          (planted[p].path & node) != (trie & node))
        continue;
      foreach (routes[key][i]) begin
        route_entry r = routes[key][i];
        bit [65:0] path = trie_key(r.v6, r.prefix);
        int stored = trie_level(r.v6, r.length);
        if (r.died != Forever || (path & node) != (trie & node)) continue;
        if (stored == level && !(r.length == c.prefix_length && path == own)) only_planted = 1'b0;
        if (stored > level && path[65-6*level-:6] != planted[p].path[65-6*level-:6])
          only_planted = 1'b0;
      end
      if (only_planted) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A route that a planted row puts out of reach of lookups
  function bit hidden(key_item k, route_entry r);
    return planted.size() > 0 && under_planted(k.v6, k.vrf, r.length, r.prefix);
  endfunction

  // Statuses that are allowed in place of OK
  static function bit capacity_status(fhd_command c, int status);
    if (c.opcode == OpRouteInsert) return status == StatusNoSpace;
    if (c.opcode == OpHostInsert || c.opcode == OpAclInsert) return status == StatusTableFull;
    return 1'b0;
  endfunction

  // Apply a command as the next version; only OK changes a table
  function void apply(fhd_command c, int status);
    int key;
    int found;
    version++;
    changed.push_back(status == StatusOk && c.opcode != OpNop);
    if (status != StatusOk) return;
    case (c.opcode)
      OpRouteInsert, OpRouteReplace, OpRouteDelete: begin
        route_entry entry;
        key   = route_key(c.v6, c.vrf);
        found = find_route(c.v6, c.vrf, c.prefix_length, c.addr);
        if (found >= 0) routes[key][found].died = version;
        if (c.opcode != OpRouteDelete) begin
          entry.v6 = c.v6;
          entry.vrf = c.vrf;
          entry.length = c.prefix_length;
          entry.prefix = family_addr(c.v6, c.addr) & prefix_mask(c.v6, c.prefix_length);
          entry.next_hop = c.next_hop;
          entry.born = version;
          entry.died = Forever;
          routes[key].push_back(entry);
        end
        if (c.opcode == OpRouteInsert) begin
          if (c.v6) routes_v6++;
          else routes_v4++;
        end
        if (c.opcode == OpRouteDelete) begin
          if (c.v6) routes_v6--;
          else routes_v4--;
        end
      end
      OpHostInsert, OpHostReplace, OpHostDelete: begin
        host_entry entry;
        found = find_host(c.vrf, c.addr);
        if (found >= 0) hosts[int'(c.vrf)][found].died = version;
        if (c.opcode != OpHostDelete) begin
          entry.vrf = c.vrf;
          entry.addr = c.addr;
          entry.next_hop = c.next_hop;
          entry.born = version;
          entry.died = Forever;
          hosts[int'(c.vrf)].push_back(entry);
        end
        if (c.opcode == OpHostInsert) host_routes++;
        if (c.opcode == OpHostDelete) host_routes--;
      end
      OpAclInsert: begin
        rule_entry entry;
        entry.rule = stored_rule(c.rule);
        entry.born = version;
        entry.died = Forever;
        rules.push_back(entry);
        acl_rules++;
      end
      OpAclDelete: begin
        found = find_rule(stored_rule(c.rule));
        if (found >= 0) rules[found].died = version;
        acl_rules--;
      end
      OpTupleMask: begin
        tuple_state state;
        state.version = version;
        state.configured = c.enable;
        state.v6 = c.enable ? c.v6 : 1'b0;
        state.mask = c.enable ? c.mask : '{default: 0};
        tuple_history[c.tuple].push_back(state);
      end
      OpRangeWrite: begin
        range_state state;
        state.version = version;
        state.dport = c.range_dport;
        state.low = c.range_low;
        state.high = c.range_high;
        range_history[c.range_index].push_back(state);
      end
      default: ;
    endcase
  endfunction

  // Route result: host route first, then the longest covering prefix
  function void lookup_route(key_item k, int at, ref result_item r);
    int best_length = -1;
    int key = route_key(k.v6, k.vrf);
    bit [127:0] dst = family_addr(k.v6, k.dst);
    int vrf = int'(k.vrf);
    if (k.v6 && hosts.exists(vrf)) begin
      foreach (hosts[vrf][i]) begin
        if (alive(hosts[vrf][i].born, hosts[vrf][i].died, at) && hosts[vrf][i].addr == k.dst) begin
          r.route_hit = 1'b1;
          r.host_hit  = 1'b1;
          r.next_hop  = hosts[vrf][i].next_hop;
          return;
        end
      end
    end
    if (!routes.exists(key)) return;
    foreach (routes[key][i]) begin
      if (!alive(routes[key][i].born, routes[key][i].died, at)) continue;
      if (hidden(k, routes[key][i])) continue;
      if (routes[key][i].length <= best_length) continue;
      if ((dst & prefix_mask(k.v6, routes[key][i].length)) != routes[key][i].prefix) continue;
      best_length = routes[key][i].length;
      r.route_hit = 1'b1;
      r.next_hop  = routes[key][i].next_hop;
    end
  endfunction

  static function bit range_hit(range_state state, key_item k);
    bit [15:0] port = state.dport ? k.dport : k.sport;
    return state.low <= port && port <= state.high;
  endfunction

  // ACL result: linear priority scan, ties to the lower rule ID
  function void lookup_acl(key_item k, int at, ref result_item r, ref bit [7:0] actions[$]);
    bit usable[TupleCount];
    acl_rule masked[TupleCount];
    acl_rule key_rule;
    bit hits[RangeCount];
    bit found = 1'b0;
    bit [15:0] best_priority;
    bit [13:0] best_id;

    // Mask the key once per tuple
    key_rule.vrf   = k.vrf;
    key_rule.src   = k.src;
    key_rule.dst   = k.dst;
    key_rule.proto = k.proto;
    key_rule.sport = k.sport;
    key_rule.dport = k.dport;
    key_rule.dscp  = k.dscp;
    for (int t = 0; t < TupleCount; t++) begin
      tuple_state state = tuple_at(t, at);
      usable[t] = state.configured && state.v6 == k.v6;
      masked[t] = mask_rule(key_rule, state.mask, state.v6);
    end
    for (int i = 0; i < RangeCount; i++) hits[i] = range_hit(range_at(i, at), k);

    foreach (rules[i]) begin
      int t;
      if (!alive(rules[i].born, rules[i].died, at)) continue;
      t = rules[i].rule.tuple;
      if (!usable[t]) continue;
      if (rules[i].rule.range0_used && !hits[rules[i].rule.range0_index]) continue;
      if (rules[i].rule.range1_used && !hits[rules[i].rule.range1_index]) continue;
      if (masked[t].vrf != rules[i].rule.vrf || masked[t].src != rules[i].rule.src ||
          masked[t].dst != rules[i].rule.dst || masked[t].proto != rules[i].rule.proto ||
          masked[t].sport != rules[i].rule.sport || masked[t].dport != rules[i].rule.dport ||
          masked[t].dscp != rules[i].rule.dscp)
        continue;
      if (found && (rules[i].rule.rule_priority < best_priority ||
                    (rules[i].rule.rule_priority == best_priority &&
                     rules[i].rule.rule_id > best_id)))
        continue;
      if (found && rules[i].rule.rule_priority == best_priority &&
          rules[i].rule.rule_id == best_id) begin
        actions.push_back(rules[i].rule.action);
        continue;
      end
      found = 1'b1;
      best_priority = rules[i].rule.rule_priority;
      best_id = rules[i].rule.rule_id;
      actions.delete();
      actions.push_back(rules[i].rule.action);
    end
    if (found) begin
      r.acl_hit = 1'b1;
      r.action  = actions[0];
      r.rule_id = best_id;
    end
  endfunction

  // Whole result at one version; actions lists every action a tie allows
  function result_item lookup(key_item k, int at, ref bit [7:0] actions[$]);
    result_item r = '{default: 0};
    r.tag = k.tag;
    actions.delete();
    lookup_route(k, at, r);
    lookup_acl(k, at, r, actions);
    return r;
  endfunction

  // Live entries for the key generator
  function void live_routes(ref route_entry list[$]);
    list.delete();
    foreach (routes[key])
    foreach (routes[key][i]) if (routes[key][i].died == Forever) list.push_back(routes[key][i]);
  endfunction

  function void live_hosts(ref host_entry list[$]);
    list.delete();
    foreach (hosts[vrf])
    foreach (hosts[vrf][i]) if (hosts[vrf][i].died == Forever) list.push_back(hosts[vrf][i]);
  endfunction

  function void live_rules(ref acl_rule list[$]);
    list.delete();
    foreach (rules[i]) if (rules[i].died == Forever) list.push_back(rules[i].rule);
  endfunction

  // Delete reserve: one block of every class a pool hands out
  static function int pool_reserve(int pool);
    int words = 0;
    if (pool == 0) return 0;
    foreach (SizeClasses[i])
    if (pool == ResultPool || SizeClasses[i] <= 66) words += SizeClasses[i];
    return words;
  endfunction

  // Words an insert may take from a pool
  static function int pool_capacity(int pool);
    return PoolWords[pool] - pool_reserve(pool);
  endfunction

  // Trie key and level of a route, as the canonical trie places it
  static function bit [65:0] trie_key(bit v6, bit [127:0] addr);
    return fhd_trie_shape::trie_key(v6, addr);
  endfunction

  static function int trie_level(bit v6, int length);
    return fhd_trie_shape::trie_level(v6, length);
  endfunction

  // Canonical trie of the routes alive at one version, in one VRF and family or in all
  function fhd_trie_shape trie_at(int at, int only_key);
    fhd_trie_shape shape = new();
    foreach (routes[key]) begin
      if (only_key >= 0 && key != only_key) continue;
      foreach (routes[key][i])
      if (alive(routes[key][i].born, routes[key][i].died, at))
        shape.insert_route(routes[key][i].v6, routes[key][i].vrf, routes[key][i].length,
                           routes[key][i].prefix);
    end
    return shape;
  endfunction

  // Words in use per pool, every array at its size class
  function void pool_words(int at, output int used[PoolCount]);
    fhd_trie_shape shape = trie_at(at, -1);
    longint words[PoolCount];
    int skips[TrieSkipMax+1];
    shape.shape_words(words, skips);
    foreach (used[p]) used[p] = int'(words[p]);
  endfunction

  function bit route_present(bit v6, bit [9:0] vrf, int length, bit [127:0] addr, int at);
    int key = route_key(v6, vrf);
    bit [127:0] prefix = family_addr(v6, addr) & prefix_mask(v6, length);
    if (!routes.exists(key)) return 1'b0;
    foreach (routes[key][i])
    if (alive(
            routes[key][i].born, routes[key][i].died, at
        ) && routes[key][i].length == length && routes[key][i].prefix == prefix)
      return 1'b1;
    return 1'b0;
  endfunction

  // Words in use after version at, and words a route insert needs at once: every array it
  // changes takes a new block while the old one is still held
  function void insert_need(int at, fhd_command c, output int used[PoolCount],
                            output int need[PoolCount]);
    fhd_trie_shape shape = trie_at(at, route_key(c.v6, c.vrf));
    pool_words(at, used);
    shape.plan_insert(c.v6, c.vrf, c.prefix_length, family_addr(c.v6, c.addr) & prefix_mask(
                      c.v6, c.prefix_length));
    foreach (need[p]) need[p] = 0;
    foreach (shape.taken[i])
    need[shape.taken[i].pool] += fhd_trie_shape::class_words(shape.taken[i].entries);
  endfunction

  // Whether the insert fits every pool by free words
  function bit insert_fits(int at, fhd_command c, output string detail);
    int used[PoolCount];
    int need[PoolCount];
    bit fits = 1'b1;
    insert_need(at, c, used, need);
    detail = "";
    for (int p = 0; p < PoolCount; p++) begin
      if (need[p] == 0) continue;
      if (used[p] + need[p] > pool_capacity(p)) fits = 1'b0;
      detail = {
        detail,
        $sformatf(
            " pool %0d: %0d in use, %0d needed, %0d usable;", p, used[p], need[p], pool_capacity(p)
        )
      };
    end
    return fits;
  endfunction

  // Drop route entries that died at or before a version no lookup can still see
  function void prune_routes(int oldest);
    foreach (routes[key]) begin
      route_entry kept[$];
      foreach (routes[key][i]) if (routes[key][i].died > oldest) kept.push_back(routes[key][i]);
      routes[key] = kept;
    end
  endfunction

  // Drop every entry that died at or before a version no lookup can still see
  function void prune(int oldest);
    rule_entry kept_rules[$];
    prune_routes(oldest);
    foreach (hosts[vrf]) begin
      host_entry kept[$];
      foreach (hosts[vrf][i]) if (hosts[vrf][i].died > oldest) kept.push_back(hosts[vrf][i]);
      hosts[vrf] = kept;
    end
    foreach (rules[i]) if (rules[i].died > oldest) kept_rules.push_back(rules[i]);
    rules = kept_rules;
  endfunction
endclass

// Capacity route tables and trie usage

`ifndef FHD_CAPACITY_ROUTES_SVH
`define FHD_CAPACITY_ROUTES_SVH

// Length mix and clustering rule of the capacity test:
// - IPv4: /8-/15 2%, /16 4%, /17 1%, /18 2%, /19 3%, /20 5%, /21 5%, /22 11%, /23 9%, /24 56%,
//   /25-/32 2%. IPv6: /19-/31 3%, /32 12%, /33-/35 3%, /36 4%, /40 6%, /44 10%, /45-/47 4%,
//   /48 46%, /49-/55 2%, /56 5%, /57-/64 4%, /65-/66 1%.
// - A range share is split evenly over its lengths, rounding remainders go to the shortest
//   lengths of the range, and the remainder of the whole table goes to /24 or /48.
// - The lengths are shuffled, the first 80 percent go to VRF 0 and the rest to VRFs 1 to 1,023
//   in turn, separately for each family.
// - Routes longer than /16 (IPv4) or /32 (IPv6) are cut into clusters of 64 in shuffled order
//   under a random covering /16 or /32 that no other cluster of the VRF uses. Inside a cluster
//   the routes of one length take consecutive prefixes from a random starting point, wrapping
//   inside the covering prefix. A cluster never takes more routes of one length than the
//   covering prefix holds, and a route that would overflow waits for the next cluster.
// - Shorter routes get random prefixes. VRF 0 has more /8 and /9 routes than half of those
//   prefixes, so a short length that has used half of its prefixes in a VRF passes the route on
//   to the next longer length.

typedef struct {
  bit         v6;
  bit [9:0]   vrf;
  int         length;
  bit [127:0] prefix;
  bit [19:0]  next_hop;
} capacity_route;

localparam int CapacityClusterSize = 64;
localparam int CapacityVrfs = 1024;

// Route table generator
class fhd_route_table;
  capacity_route routes[$];
  fhd_random random;

  // Prefixes and cluster bases already handed out
  bit taken[bit [146:0]];
  bit bases[bit [42:0]];
  int short_used[bit [18:0]];

  // Mix ranges: family, first and last length, percent of the family
  int mix_v6[$];
  int mix_first[$];
  int mix_last[$];
  int mix_percent[$];

  function new(int seed);
    random = new(seed, 11);
    add_range(0, 8, 15, 2);
    add_range(0, 16, 16, 4);
    add_range(0, 17, 17, 1);
    add_range(0, 18, 18, 2);
    add_range(0, 19, 19, 3);
    add_range(0, 20, 20, 5);
    add_range(0, 21, 21, 5);
    add_range(0, 22, 22, 11);
    add_range(0, 23, 23, 9);
    add_range(0, 24, 24, 56);
    add_range(0, 25, 32, 2);
    add_range(1, 19, 31, 3);
    add_range(1, 32, 32, 12);
    add_range(1, 33, 35, 3);
    add_range(1, 36, 36, 4);
    add_range(1, 40, 40, 6);
    add_range(1, 44, 44, 10);
    add_range(1, 45, 47, 4);
    add_range(1, 48, 48, 46);
    add_range(1, 49, 55, 2);
    add_range(1, 56, 56, 5);
    add_range(1, 57, 64, 4);
    add_range(1, 65, 66, 1);
  endfunction

  function void add_range(int v6, int first, int last, int percent);
    mix_v6.push_back(v6);
    mix_first.push_back(first);
    mix_last.push_back(last);
    mix_percent.push_back(percent);
  endfunction

  static function int cluster_base(bit v6);
    return v6 ? 32 : 16;
  endfunction

  static function int address_bits(bit v6);
    return v6 ? 128 : 32;
  endfunction

  static function bit [146:0] route_id(bit v6, bit [9:0] vrf, int length, bit [127:0] prefix);
    return {v6, vrf, 8'(length), prefix};
  endfunction

  function bit [63:0] draw64();
    return {random.word(), random.word()};
  endfunction

  // Exact route count of every length for one family
  function void length_counts(bit v6, int count, ref int counts[129]);
    int assigned = 0;
    int largest = v6 ? 48 : 24;
    for (int l = 0; l <= 128; l++) counts[l] = 0;
    foreach (mix_first[b]) begin
      int first = mix_first[b];
      int lengths = mix_last[b] - first + 1;
      int share;
      if (mix_v6[b] != int'(v6)) continue;
      share = int'(longint'(count) * mix_percent[b] / 100);
      for (int l = first; l <= mix_last[b]; l++)
      counts[l] = share / lengths + ((l - first) < (share % lengths) ? 1 : 0);
      assigned += share;
    end
    counts[largest] += count - assigned;
  endfunction

  // Shuffle in place
  function void shuffle(ref int items[$]);
    for (int i = items.size() - 1; i > 0; i--) begin
      int j = int'(random.range(i));
      int held = items[i];
      items[i] = items[j];
      items[j] = held;
    end
  endfunction

  function void add(bit v6, bit [9:0] vrf, int length, bit [127:0] prefix);
    capacity_route r;
    r.v6 = v6;
    r.vrf = vrf;
    r.length = length;
    r.prefix = prefix;
    r.next_hop = 20'(1 + random.range(20'hffffe));
    taken[route_id(v6, vrf, length, prefix)] = 1'b1;
    routes.push_back(r);
  endfunction

  // Random prefix of a short length, passed on once half of the length is used
  function void add_short(bit v6, bit [9:0] vrf, int length);
    bit [127:0] prefix;
    bit [127:0] mask;
    int limit = cluster_base(v6);
    while (length < limit && length < 31 &&
           short_used[{v6, vrf, 8'(length)}] >= (1 << (length - 1)))
    length++;
    mask = fhd_model::prefix_mask(v6, length);
    do
    prefix = {draw64(), draw64()} & mask;
    while (taken.exists(
        route_id(v6, vrf, length, prefix)
    ));
    short_used[{v6, vrf, 8'(length)}]++;
    add(v6, vrf, length, prefix);
  endfunction

  // Place one cluster under a fresh covering prefix
  function void add_cluster(bit v6, bit [9:0] vrf, int lengths[$]);
    int base = cluster_base(v6);
    int width = address_bits(v6);
    bit [31:0] index;
    bit [127:0] covering;
    int counts[129];
    do
    index = v6 ? random.word() : 32'(random.range(16'hffff));
    while (bases.exists(
        {v6, vrf, index}
    ));
    bases[{v6, vrf, index}] = 1'b1;
    covering = v6 ? {index, 96'h0} : {96'h0, index[15:0], 16'h0};
    foreach (counts[l]) counts[l] = 0;
    foreach (lengths[i]) counts[lengths[i]]++;
    for (int l = base + 1; l <= 128; l++) begin
      bit [63:0] slots;
      bit [63:0] start;
      if (counts[l] == 0) continue;
      slots = 64'h1 << (l - base);
      start = draw64() & (slots - 1);
      for (int j = 0; j < counts[l]; j++) begin
        bit [ 63:0] offset = (start + 64'(j)) & (slots - 1);
        bit [127:0] prefix = covering | (128'(offset) << (width - l));
        if (taken.exists(route_id(v6, vrf, l, prefix))) continue;
        add(v6, vrf, l, prefix);
      end
    end
  endfunction

  // Cut the long routes of one VRF into clusters of 64
  function void add_clusters(bit v6, bit [9:0] vrf, int lengths[$]);
    int base = cluster_base(v6);
    int waiting[$];
    int next = 0;
    while (next < lengths.size() || waiting.size() > 0) begin
      int cluster[  $];
      int skipped[  $];
      int counts [129];
      foreach (counts[l]) counts[l] = 0;

      // Take waiting routes first, skip a length whose prefixes are used up
      while (cluster.size() < CapacityClusterSize && (waiting.size() > 0 || next < lengths.size()))
      begin
        int length;
        if (waiting.size() > 0) length = waiting.pop_front();
        else begin
          length = lengths[next];
          next++;
        end
        if (length - base < 7 && counts[length] >= (1 << (length - base))) begin
          skipped.push_back(length);
          continue;
        end
        counts[length]++;
        cluster.push_back(length);
      end
      waiting = {skipped, waiting};
      add_cluster(v6, vrf, cluster);
    end
  endfunction

  // Generate one family's routes
  function void generate_family(bit v6, int count);
    int counts[129];
    int lengths[$];
    int per_vrf[CapacityVrfs][$];
    int vrf_zero = int'((longint'(count) * 80 + 50) / 100);
    if (count <= 0) return;
    length_counts(v6, count, counts);
    for (int l = 0; l <= 128; l++) for (int i = 0; i < counts[l]; i++) lengths.push_back(l);
    shuffle(lengths);
    foreach (lengths[i]) begin
      int vrf = (i < vrf_zero) ? 0 : 1 + (i - vrf_zero) % (CapacityVrfs - 1);
      per_vrf[vrf].push_back(lengths[i]);
    end
    for (int vrf = 0; vrf < CapacityVrfs; vrf++) begin
      int long_lengths[$];
      foreach (per_vrf[vrf][i]) begin
        if (per_vrf[vrf][i] > cluster_base(v6)) long_lengths.push_back(per_vrf[vrf][i]);
        else add_short(v6, 10'(vrf), per_vrf[vrf][i]);
      end
      add_clusters(v6, 10'(vrf), long_lengths);
    end
  endfunction

  // Generate both families, appended to the routes already made
  function void generate_routes(int count_v4, int count_v6);
    generate_family(1'b0, count_v4);
    generate_family(1'b1, count_v6);
  endfunction

  // Route indices in prefix order per VRF: VRF, family, address, then length
  function void prefix_order(int first, ref int order[$]);
    int by_prefix[bit [146:0]];
    for (int i = first; i < routes.size(); i++)
    by_prefix[{routes[i].vrf, routes[i].v6, routes[i].prefix, 8'(routes[i].length)}] = i;
    order.delete();
    foreach (by_prefix[key]) order.push_back(by_prefix[key]);
  endfunction

  function void random_order(int first, ref int order[$]);
    order.delete();
    for (int i = first; i < routes.size(); i++) order.push_back(i);
    shuffle(order);
  endfunction

  // Routes of each length, for the log
  function string mix_summary(bit v6, int first);
    int counts[129];
    int total = 0;
    string text = "";
    foreach (counts[l]) counts[l] = 0;
    for (int i = first; i < routes.size(); i++)
    if (routes[i].v6 == v6) begin
      counts[routes[i].length]++;
      total++;
    end
    for (int l = 0; l <= 128; l++)
    if (counts[l] > 0) text = {text, $sformatf(" /%0d:%0d", l, counts[l])};
    return $sformatf("%s %0d routes:%s", v6 ? "IPv6" : "IPv4", total, text);
  endfunction
endclass

// Pools, row widths, delete reserves and size classes of the specification
localparam int CapacityPools = 12;
localparam int CapacityResultPool = 11;
localparam int CapacitySlash48Level = 7;
localparam int CapacityNodeBits = 163;
localparam int CapacityNode7Bits = 227;
localparam int CapacitySkipMax = TrieSkipMax;
localparam int CapacityResultBits = 20;
localparam int CapacityLevelReserve = 352;
localparam int CapacityResultReserve = 663;
localparam int CapacityRootRows = 2048;
localparam int CapacityLargestChildClass = 66;
localparam int CapacityLargestResultClass = 127;
localparam int CapacityClasses = ClassCount;
localparam longint CapacityUnlimited = 64'h3fff_ffff_ffff;
localparam int CapacityClassWords[CapacityClasses] = SizeClasses;

// Budget of the figure of merit: 96 bits per route at 90 percent of 256K IPv4 and 64K IPv6
localparam int CapacityRatedV4 = 262144;
localparam int CapacityRatedV6 = 65536;
localparam longint CapacityBudgetRoutes = 294912;
localparam longint CapacityBudgetBits = 28311552;
localparam int CapacityBitsPerRoute = 96;

// Host table: two ways of 10,240 rows of two 159-bit slots, rated for 32K host routes
localparam longint CapacityHostBits = 2 * 10240 * 318;
localparam longint CapacityHostRoutes = 32768;

// ASAP7 fakeram tiles: 256 x 256 for memories of at most 512 rows, else 2,048 x 39
localparam int CapacityShallowRows = 512;
localparam int CapacityShallowTileRows = 256;
localparam int CapacityShallowTileWidth = 256;
localparam int CapacityDeepTileRows = 2048;
localparam int CapacityDeepTileWidth = 39;

function automatic int capacity_row_bits(int pool);
  if (pool == CapacityResultPool) return CapacityResultBits;
  if (pool == CapacitySlash48Level) return CapacityNode7Bits;
  return CapacityNodeBits;
endfunction

function automatic int capacity_reserve(int pool);
  if (pool == 0) return 0;
  return (pool == CapacityResultPool) ? CapacityResultReserve : CapacityLevelReserve;
endfunction

// Largest block one update takes from a pool
function automatic int capacity_working(int pool);
  if (pool == 0) return 1;
  return (pool == CapacityResultPool) ? CapacityLargestResultClass : CapacityLargestChildClass;
endfunction

// Bits of one memory once padded to whole fakeram tiles
function automatic longint capacity_padded_bits(longint rows, int width);
  longint tile_rows = (rows <= CapacityShallowRows) ? CapacityShallowTileRows : CapacityDeepTileRows;
  longint tile_width = (rows <= CapacityShallowRows) ? CapacityShallowTileWidth :
      CapacityDeepTileWidth;
  longint depth = (rows + tile_rows - 1) / tile_rows;
  longint columns = (longint'(width) + tile_width - 1) / tile_width;
  return depth * tile_rows * columns * tile_width;
endfunction

// Order in which a pool looks for a block: its own list, the bump region, a larger list
typedef enum int {
  AllocOwnBumpSmallest = 0,
  AllocBumpOwnSmallest = 1,
  AllocOwnBumpLargest  = 2
} alloc_order_e;

// One array of the canonical trie and the node that owns it
typedef struct {
  int pool;
  int entries;
  bit [76:0] owner;
} usage_block;

localparam longint CapacityNoBlock = -1;
localparam int CapacityResultTagWords = 3;

// Free space of one pool at word level. Every free block is on the list of the largest class
// that fits inside it, so a block on list k or above serves class k. A block of tag_words or
// more carries boundary tags and merges with tagged free neighbours on release, and a released
// block that ends at the bump pointer lowers it. The delete reserve is carved at the bottom.
class fhd_pool_shadow;
  longint size;
  longint bump;
  longint floor;
  longint peak;
  bit merging;
  int tag_words;

  // Free blocks by first word, tagged blocks by last word, and the list links
  longint free_size[longint];
  longint tail_head[longint];
  longint link_next[longint];
  longint link_prev[longint];
  longint list_head[CapacityClasses];
  longint list_blocks[CapacityClasses];
  longint listed;

  // Delete reserve, one block per class
  longint reserve_at[CapacityClasses];
  bit reserve_held[CapacityClasses];
  int reserve_classes;

  function new(longint size, int reserve_classes, bit merging, int tag_words);
    this.size = size;
    this.merging = merging;
    this.tag_words = tag_words;
    this.reserve_classes = reserve_classes;
    bump = 0;
    peak = 0;
    listed = 0;
    foreach (list_head[c]) begin
      list_head[c] = CapacityNoBlock;
      list_blocks[c] = 0;
      reserve_held[c] = 1'b0;
      reserve_at[c] = CapacityNoBlock;
    end

    // Carve the reserve
    for (int c = 0; c < reserve_classes; c++) begin
      reserve_at[c]   = bump;
      reserve_held[c] = 1'b1;
      bump += CapacityClassWords[c];
    end
    floor = bump;
  endfunction

  static function int list_of(longint words);
    for (int c = CapacityClasses - 1; c > 0; c--) if (words >= CapacityClassWords[c]) return c;
    return 0;
  endfunction

  function bit carries_tags(longint words);
    return merging && words >= tag_words;
  endfunction

  function longint never_used();
    return size - bump;
  endfunction

  function longint reserve_words();
    longint words = 0;
    for (int c = 0; c < reserve_classes; c++) words += CapacityClassWords[c];
    return words;
  endfunction

  function bit reserve_whole();
    for (int c = 0; c < reserve_classes; c++) if (!reserve_held[c]) return 1'b0;
    return 1'b1;
  endfunction

  // Push a free block on the head of its list
  function void push(longint at, longint words);
    int list = list_of(words);
    link_prev[at] = CapacityNoBlock;
    link_next[at] = list_head[list];
    if (list_head[list] != CapacityNoBlock) link_prev[list_head[list]] = at;
    list_head[list] = at;
    list_blocks[list]++;
    free_size[at] = words;
    if (carries_tags(words)) tail_head[at+words-1] = at;
    listed += words;
  endfunction

  // Take a free block off its list, wherever it sits
  function void unlink(longint at);
    longint words = free_size[at];
    int list = list_of(words);
    longint previous = link_prev[at];
    longint following = link_next[at];
    if (previous != CapacityNoBlock) link_next[previous] = following;
    else list_head[list] = following;
    if (following != CapacityNoBlock) link_prev[following] = previous;
    list_blocks[list]--;
    if (carries_tags(words)) tail_head.delete(at + words - 1);
    free_size.delete(at);
    link_next.delete(at);
    link_prev.delete(at);
    listed -= words;
  endfunction

  // Whether a block of the class can be had from any source
  function bit can_supply(int size_class);
    if (never_used() >= CapacityClassWords[size_class]) return 1'b1;
    for (int c = size_class; c < CapacityClasses; c++) if (list_blocks[c] > 0) return 1'b1;
    return 1'b0;
  endfunction

  function longint take_bump(longint words);
    longint at = bump;
    bump += words;
    if (bump - floor > peak) peak = bump - floor;
    return at;
  endfunction

  // Pop the head of a list and split off the request's part
  function longint take_listed(int list, longint words, bit tail_part);
    longint at = list_head[list];
    longint block = free_size[at];
    unlink(at);
    if (block == words) return at;
    if (tail_part) begin
      push(at, block - words);
      return at + block - words;
    end
    push(at + words, block - words);
    return at;
  endfunction

  // Take a block of the class, or return CapacityNoBlock
  function longint take(int size_class, alloc_order_e order, bit tail_part);
    longint words = CapacityClassWords[size_class];
    if (order == AllocBumpOwnSmallest && never_used() >= words) return take_bump(words);
    if (list_blocks[size_class] > 0) return take_listed(size_class, words, tail_part);
    if (order != AllocBumpOwnSmallest && never_used() >= words) return take_bump(words);
    if (order == AllocOwnBumpLargest) begin
      for (int c = CapacityClasses - 1; c > size_class; c--)
      if (list_blocks[c] > 0) return take_listed(c, words, tail_part);
    end else begin
      for (int c = size_class + 1; c < CapacityClasses; c++)
      if (list_blocks[c] > 0) return take_listed(c, words, tail_part);
    end
    return CapacityNoBlock;
  endfunction

  // Release a block, merging it with tagged free neighbours
  function void give_back(longint at, longint words);
    longint start = at;
    longint length = words;
    longint above = at + words;
    if (!carries_tags(words)) begin
      push(at, words);
      return;
    end

    // Merge the free block below
    if (tail_head.exists(at - 1)) begin
      start = tail_head[at-1];
      length += free_size[start];
      unlink(start);
    end

    // Lower the bump pointer, or merge the free block above
    if (above == bump) begin
      bump = start;
      return;
    end
    if (free_size.exists(above) && carries_tags(free_size[above])) begin
      length += free_size[above];
      unlink(above);
    end
    push(start, length);
  endfunction

  function longint draw_reserve(int size_class);
    if (size_class >= reserve_classes || !reserve_held[size_class]) return CapacityNoBlock;
    reserve_held[size_class] = 1'b0;
    return reserve_at[size_class];
  endfunction

  // Refill the reserve from the head of a marked block and release the rest
  function void refill(longint at, longint words, int size_class);
    longint head = CapacityClassWords[size_class];
    reserve_at[size_class]   = at;
    reserve_held[size_class] = 1'b1;
    if (words > head) give_back(at + head, words - head);
  endfunction

  // Faults in the free blocks: overlap, a missed merge, a block at the bump pointer or past it,
  // or lists that disagree with the blocks
  function int faults();
    int found = 0;
    longint previous_end = -1;
    bit previous_tagged = 1'b0;
    longint words = 0;
    longint blocks[CapacityClasses];
    foreach (blocks[c]) blocks[c] = 0;
    foreach (free_size[at]) begin
      longint length = free_size[at];
      if (at < previous_end) found++;
      if (at == previous_end && previous_tagged && carries_tags(length)) found++;
      if (at + length > bump) found++;
      if (merging && carries_tags(length) && at + length == bump) found++;
      previous_end = at + length;
      previous_tagged = carries_tags(length);
      words += length;
      blocks[list_of(length)]++;
    end
    if (words != listed) found++;
    foreach (blocks[c]) if (blocks[c] != list_blocks[c]) found++;
    return found;
  endfunction

  // Free blocks per list, for the log
  function string list_summary();
    string text = "";
    for (int c = 0; c < CapacityClasses; c++)
    if (list_blocks[c] > 0)
      text = {text, $sformatf(" %0d:%0d", CapacityClassWords[c], list_blocks[c])};
    return text;
  endfunction
endclass

// Canonical trie of the live table, with a shadow of the free blocks of every pool at word
// level. Each array of the trie has an owner node and an address, so a release meets the same
// neighbours as in the block. Every take of a command comes before its first release. A delete
// that finds no block draws the reserve of its class, and the block it frees in that pool
// refills the reserve from its head and releases the rest.
class fhd_trie_usage extends fhd_trie_shape;
  // Allocation policy, shared by every shadow of a run
  static alloc_order_e order = AllocOwnBumpSmallest;
  static bit tail_part = 1'b0;
  static bit result_merging = 1'b0;

  // Sizing runs: a pool that cannot supply a block grows instead of refusing, so the commands
  // stay those of a clean run and every pool's own size can be judged in one run
  static bit outgrow = 1'b0;
  longint commands;
  longint outgrown_at[CapacityPools];

  longint needed[CapacityPools];
  fhd_pool_shadow pools[CapacityPools];

  // Address and words of every live array by owner, and the blocks of the last command
  longint block_at[bit [76:0]];
  longint block_words[bit [76:0]];
  usage_block taken_blocks[$];
  usage_block freed_blocks[$];

  // Reserve class drawn by the current delete per pool, plus one, and draws so far
  int reserve_drawn[CapacityPools];
  longint reserve_draws[CapacityPools];

  // Blocks the shadow could not supply, and commands whose owners disagree with the shape
  longint shadow_misses;
  longint owner_mismatches;

  function new();
    longint unlimited[CapacityPools];
    foreach (unlimited[p]) unlimited[p] = CapacityUnlimited;
    commands = 0;
    foreach (needed[p]) begin
      needed[p] = 0;
      outgrown_at[p] = 0;
      reserve_drawn[p] = 0;
      reserve_draws[p] = 0;
    end
    shadow_misses = 0;
    owner_mismatches = 0;
    set_pools(unlimited);
  endfunction

  static function string policy_name();
    string name;
    case (order)
      AllocBumpOwnSmallest: name = "bump region, own list, smallest larger list";
      AllocOwnBumpLargest: name = "own list, bump region, largest larger list";
      default: name = "own list, bump region, smallest larger list";
    endcase
    return $sformatf(
        "%s; split gives the request the %s; result pool %s",
        name,
        tail_part ? "tail" : "head",
        result_merging ? "merges" : "does not merge"
    );
  endfunction

  // Pools from POOL_FREE after reset, with the reserve carved below
  function void set_pools(longint free_words[CapacityPools]);
    for (int p = 0; p < CapacityPools; p++) begin
      int classes = 0;
      bit merging = (p >= 1 && p < CapacityResultPool) || (p == CapacityResultPool && result_merging);
      int tag_words = (p == CapacityResultPool) ? CapacityResultTagWords : 1;
      if (p == CapacityResultPool) classes = CapacityClasses;
      else if (p > 0) classes = class_index(CapacityLargestChildClass) + 1;
      if (free_words[p] >= CapacityUnlimited)
        pools[p] = new(CapacityUnlimited, classes, merging, tag_words);
      else pools[p] = new(free_words[p] + capacity_reserve(p), classes, merging, tag_words);
    end
  endfunction

  function longint never_used(int pool);
    return pools[pool].never_used();
  endfunction

  function longint high_water(int pool);
    return pools[pool].peak;
  endfunction

  // Words on the free lists
  function longint listed_words(int pool);
    return pools[pool].listed;
  endfunction

  function bit can_supply(int pool, int size_class);
    return pools[pool].can_supply(size_class);
  endfunction

  static function bit [76:0] owner_key(int kind, trie_node_id id);
    return {2'(kind), id};
  endfunction

  // Blocks with their owners, in the order of the shape's own lists
  function void path_blocks(trie_node_id path[TrieLevels], bit root_before, bit root_after,
                            int results_before[TrieLevels], int results_after[TrieLevels],
                            int children_before[TrieLevels], int children_after[TrieLevels]);
    taken_blocks.delete();
    freed_blocks.delete();
    if (root_after && !root_before) taken_blocks.push_back('{0, 1, owner_key(0, path[0])});
    if (root_before && !root_after) freed_blocks.push_back('{0, 1, owner_key(0, path[0])});
    for (int l = 0; l < TrieLevels; l++) begin
      if (results_after[l] != results_before[l]) begin
        if (results_after[l] > 0)
          taken_blocks.push_back('{CapacityResultPool, results_after[l], owner_key(1, path[l])});
        if (results_before[l] > 0)
          freed_blocks.push_back('{CapacityResultPool, results_before[l], owner_key(1, path[l])});
      end
      if (children_after[l] != children_before[l]) begin
        if (children_after[l] > 0)
          taken_blocks.push_back('{l + 1, children_after[l], owner_key(2, path[l])});
        if (children_before[l] > 0)
          freed_blocks.push_back('{l + 1, children_before[l], owner_key(2, path[l])});
      end
    end

    // Check the owners against the shape's own lists
    if (taken_blocks.size() != taken.size() || freed_blocks.size() != freed.size())
      owner_mismatches++;
    else begin
      foreach (taken[i])
      if (taken[i].pool != taken_blocks[i].pool || taken[i].entries != taken_blocks[i].entries)
        owner_mismatches++;
      foreach (freed[i])
      if (freed[i].pool != freed_blocks[i].pool || freed[i].entries != freed_blocks[i].entries)
        owner_mismatches++;
    end
  endfunction

  // Change the trie by one route and find the blocks it takes and frees
  function void change(capacity_route r, bit adding);
    trie_node_id path[TrieLevels];
    int leaf = route_path(r.v6, r.vrf, r.length, r.prefix, path);
    bit root_before;
    bit root_after;
    int results_before[TrieLevels];
    int results_after[TrieLevels];
    int children_before[TrieLevels];
    int children_after[TrieLevels];
    path_arrays(path, leaf, root_before, results_before, children_before);
    if (adding) insert_route(r.v6, r.vrf, r.length, r.prefix);
    else remove_route(r.v6, r.vrf, r.length, r.prefix);
    path_arrays(path, leaf, root_after, results_after, children_after);
    path_blocks(path, root_before, root_after, results_before, results_after, children_before,
                children_after);
  endfunction

  function void outgrow_pool(int pool);
    if (outgrown_at[pool] == 0) outgrown_at[pool] = commands;
    pools[pool].size = CapacityUnlimited;
  endfunction

  function bit any_outgrown();
    foreach (outgrown_at[p]) if (outgrown_at[p] != 0) return 1'b1;
    return 1'b0;
  endfunction

  // Apply the blocks of the last command, every take before any release
  function void commit(bit deleting);
    longint old_at[$];
    commands++;

    // Find the blocks to release
    foreach (freed_blocks[i]) begin
      bit [76:0] owner = freed_blocks[i].owner;
      if (block_at.exists(owner)) begin
        old_at.push_back(block_at[owner]);
        block_at.delete(owner);
        block_words.delete(owner);
      end else old_at.push_back(CapacityNoBlock);
    end

    // Take new blocks, drawing the reserve for a delete
    foreach (taken_blocks[i]) begin
      int pool = taken_blocks[i].pool;
      int size_class = class_index(taken_blocks[i].entries);
      longint at = pools[pool].take(size_class, order, tail_part);
      if (at == CapacityNoBlock && deleting) begin
        at = pools[pool].draw_reserve(size_class);
        if (at != CapacityNoBlock) begin
          reserve_drawn[pool] = size_class + 1;
          reserve_draws[pool]++;
        end
      end
      if (at == CapacityNoBlock && outgrow) begin
        outgrow_pool(pool);
        at = pools[pool].take(size_class, order, tail_part);
      end
      if (at == CapacityNoBlock) shadow_misses++;
      block_at[taken_blocks[i].owner] = at;
      block_words[taken_blocks[i].owner] = CapacityClassWords[size_class];
      needed[pool] += CapacityClassWords[size_class];
    end

    // Release the old blocks, the marked one refilling the reserve
    foreach (freed_blocks[i]) begin
      int pool = freed_blocks[i].pool;
      int size_class = class_index(freed_blocks[i].entries);
      int drawn = reserve_drawn[pool] - 1;
      longint words = CapacityClassWords[size_class];
      needed[pool] -= words;
      if (old_at[i] == CapacityNoBlock) continue;
      if (drawn >= 0 && size_class >= drawn) begin
        pools[pool].refill(old_at[i], words, drawn);
        reserve_drawn[pool] = 0;
      end else pools[pool].give_back(old_at[i], words);
    end
    foreach (reserve_drawn[p]) reserve_drawn[p] = 0;
  endfunction

  // Words that are not exactly one of live, free or reserve below the bump pointer, per pool,
  // plus the faults of the free blocks themselves
  function longint pool_faults(int pool);
    longint start_words[longint];
    longint next_word = 0;
    longint found = pools[pool].faults();

    // Gather live, free and reserve blocks by first word
    foreach (block_at[owner]) begin
      if (block_pool(owner) != pool || block_at[owner] == CapacityNoBlock) continue;
      if (start_words.exists(block_at[owner])) found++;
      start_words[block_at[owner]] = block_words[owner];
    end
    foreach (pools[pool].free_size[at]) begin
      if (start_words.exists(at)) found++;
      start_words[at] = pools[pool].free_size[at];
    end
    for (int c = 0; c < pools[pool].reserve_classes; c++)
    if (pools[pool].reserve_held[c]) begin
      if (start_words.exists(pools[pool].reserve_at[c])) found++;
      start_words[pools[pool].reserve_at[c]] = CapacityClassWords[c];
    end

    // They must tile the words below the bump pointer exactly
    foreach (start_words[at]) begin
      if (at != next_word) found++;
      next_word = at + start_words[at];
    end
    if (next_word != pools[pool].bump) found++;
    if (pools[pool].bump > pools[pool].size) found++;
    return found;
  endfunction

  // Pool of a live array from its owner: roots, results, or the child arrays of the next level
  static function int block_pool(bit [76:0] owner);
    case (owner[76:75])
      2'd0: return 0;
      2'd1: return CapacityResultPool;
      default: return int'(owner[63:60]) + 1;
    endcase
  endfunction

  function void insert(capacity_route r);
    change(r, 1'b1);
    commit(1'b0);
  endfunction

  function void remove(capacity_route r);
    change(r, 1'b0);
    commit(1'b1);
  endfunction

  // Pools that cannot supply every block of the last command, and whether one pool gave two.
  // A pool asked for two blocks is tried on a copy.
  function bit [CapacityPools-1:0] short_pools(output bit doubled);
    bit [CapacityPools-1:0] short = '0;
    int requests[CapacityPools];
    doubled = 1'b0;
    foreach (requests[p]) requests[p] = 0;
    foreach (taken_blocks[i]) requests[taken_blocks[i].pool]++;
    for (int p = 0; p < CapacityPools; p++) begin
      if (requests[p] == 0) continue;
      if (requests[p] == 1) begin
        foreach (taken_blocks[i])
        if (taken_blocks[i].pool == p && !pools[p].can_supply(class_index(taken_blocks[i].entries)))
          short[p] = 1'b1;
      end else begin
        fhd_pool_shadow trial = new pools[p];
        doubled = 1'b1;
        foreach (taken_blocks[i])
        if (taken_blocks[i].pool == p && trial.take(
                class_index(taken_blocks[i].entries), order, tail_part
            ) == CapacityNoBlock)
          short[p] = 1'b1;
      end
    end
    return short;
  endfunction

  // Insert a route as the allocation check allows: every block or nothing. A refused route
  // leaves the trie and the shadow as they were, and taken keeps the blocks it asked for.
  function bit try_insert(capacity_route r, output bit [CapacityPools-1:0] short,
                          output bit doubled);
    trie_node_id path[TrieLevels];
    int leaf;
    change(r, 1'b1);
    short = short_pools(doubled);
    if (short != '0 && outgrow) begin
      foreach (short[p]) if (short[p]) outgrow_pool(p);
      short = '0;
    end
    if (short == '0) begin
      commit(1'b0);
      return 1'b1;
    end
    leaf = route_path(r.v6, r.vrf, r.length, r.prefix, path);
    shrink(path, leaf);
    return 1'b0;
  endfunction
endclass

`endif

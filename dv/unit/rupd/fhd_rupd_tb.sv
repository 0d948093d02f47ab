// Route update unit testbench

module fhd_rupd_bench
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
#(
    parameter int unsigned MODE = 0
) (
    input  logic        start,
    output logic        finished,
    output int unsigned passed,
    output int unsigned failed
);

  // Small pools hold their delete reserve (352 node words, 663 result words) and a little more
  localparam int unsigned SMALL_ROWS[POOLS] = '{
      4,
      368,
      368,
      368,
      400,
      400,
      376,
      360,
      360,
      360,
      360,
      1000
  };
  // Tight pools: one level-8 row beyond the reserve, five level-10 rows beyond it, and a result
  // pool that one level-7 array grown to 126 results fills exactly, after the two results of the
  // chain that takes that row
  localparam int unsigned TIGHT_RESULT_WORDS = 1283;
  localparam int unsigned TIGHT_LEVEL10_WORDS = 5;
  localparam int unsigned TIGHT_ROWS[POOLS] = '{
      LEVEL_ROWS[0],
      LEVEL_ROWS[1],
      LEVEL_ROWS[2],
      LEVEL_ROWS[3],
      LEVEL_ROWS[4],
      LEVEL_ROWS[5],
      LEVEL_ROWS[6],
      LEVEL_ROWS[7],
      reserve_words(8) + 1,
      LEVEL_ROWS[9],
      reserve_words(10) + TIGHT_LEVEL10_WORDS,
      reserve_words(POOL_RESULT) + TIGHT_RESULT_WORDS
  };
  localparam int unsigned MODE_FULL = 0;
  localparam int unsigned MODE_SMALL = 1;
  localparam int unsigned MODE_TIGHT = 2;
  localparam int unsigned TB_POOL_ROWS[POOLS] = (MODE == MODE_SMALL) ? SMALL_ROWS
      : (MODE == MODE_TIGHT) ? TIGHT_ROWS : POOL_ROWS_DEFAULT;
  localparam int unsigned UPDATE_LIMIT = 2000;
  localparam int unsigned HANG_CYCLES = 10000;

  typedef struct {
    logic [VRF_W-1:0]        vrf;
    family_e                 family;
    logic [PREFIX_LEN_W-1:0] length;
    logic [ADDR_W-1:0]       addr;
    logic [NEXT_HOP_W-1:0]   next_hop;
  } route_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [PHASE_W-1:0] phase;
  int unsigned since_publish;

  fhd_slot_if slot ();
  fhd_cmd_if route_cmd ();
  fhd_stat_if stat ();
  fhd_alloc_if alloc_link ();
  fhd_bank_if #(
      .ADDR_W(ROOT_INDEX_W),
      .DATA_W(ROOT_W)
  ) root_port ();
  fhd_bank_if #(
      .ADDR_W(NODE_ADDR_W),
      .DATA_W(NODE_PORT_W)
  ) node_port[LEVELS] ();
  fhd_bank_if #(
      .ADDR_W(RESULT_ADDR_W),
      .DATA_W(RESULT_W)
  ) result_port ();

  logic [ROOT_W-1:0] root_rdata;
  logic [NODE7_W-1:0] node_rdata[LEVELS];
  logic [RESULT_W-1:0] result_rdata;

  // Clock a bench only while it runs, because the allocator checker clears its word maps in
  // every reset cycle
  always #1 clk = (start && !finished) ? !clk : clk;

  // Slot phase and fence as fhd_ctl drives them, without lookups
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
      since_publish <= PUBLISH_FENCE;
    end else begin
      phase <= (phase == PHASE_W'(SLOT_PERIOD - 1)) ? '0 : phase + 1'b1;
      if (route_cmd.publish) begin
        since_publish <= 0;
      end else if (since_publish < PUBLISH_FENCE) begin
        since_publish <= since_publish + 1;
      end
    end
  end

  assign slot.phase = phase;
  assign stat.stash_used = '0;
  assign route_cmd.fence_open = (since_publish >= PUBLISH_FENCE);

  fhd_bank #(
      .ROWS(ROOT_ROWS),
      .WIDTH(ROOT_W),
      .PORT_ADDR_W(ROOT_INDEX_W),
      .OFFSET(OFS_ROOT),
      .LATENCY(LAT_ROOT),
      .SWEPT(1'b1),
      .SEED(1)
  ) u_root (
      .clk(clk),
      .rst_n(rst_n),
      .slot(slot),
      .lookup_en(1'b0),
      .lookup_addr('0),
      .rdata(root_rdata),
      .port(root_port)
  );

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    fhd_bank #(
        .ROWS(LEVEL_ROWS[level]),
        .WIDTH(level_width(level)),
        .PORT_ADDR_W(NODE_ADDR_W),
        .PORT_DATA_W(NODE_PORT_W),
        .OFFSET(OFS_LEVEL0 + LEVEL_CYCLES * level),
        .LATENCY(LAT_NODE),
        .SEED(2 + level)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .slot(slot),
        .lookup_en(1'b0),
        .lookup_addr('0),
        .rdata(node_rdata[level][level_width(level)-1:0]),
        .port(node_port[level])
    );
  end

  fhd_bank #(
      .ROWS(RESULT_ROWS),
      .WIDTH(RESULT_W),
      .PORT_ADDR_W(RESULT_ADDR_W),
      .OFFSET(OFS_RESULT),
      .LATENCY(LAT_RESULT),
      .SEED(20)
  ) u_result (
      .clk(clk),
      .rst_n(rst_n),
      .slot(slot),
      .lookup_en(1'b0),
      .lookup_addr('0),
      .rdata(result_rdata),
      .port(result_port)
  );

  fhd_rupd u_rupd (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(route_cmd),
      .root_port(root_port),
      .node_port(node_port),
      .result_port(result_port),
      .alloc(alloc_link)
  );

  fhd_alloc #(
      .POOL_ROWS(TB_POOL_ROWS)
  ) u_alloc (
      .clk  (clk),
      .rst_n(rst_n),
      .link (alloc_link),
      .stat (stat)
  );

  // Reference model and scoreboard
  route_t routes[$];
  int unsigned publishes = 0;
  longint unsigned busy_cycles = 0;
  longint unsigned timed_commands = 0;
  int unsigned slowest = 0;
  int unsigned splits = 0;
  int unsigned merges = 0;
  int unsigned split_slowest = 0;
  int unsigned merge_slowest = 0;

  int unsigned grants = 0;
  int unsigned reserve_grants = 0;
  int unsigned reserve_draws[POOLS] = '{default: 0};
  int unsigned deletes = 0;
  int unsigned refusals = 0;
  int unsigned tag_reads = 0;
  int unsigned tag_writes = 0;
  int unsigned returns = 0;
  int unsigned releases = 0;

  // Allocator state of one pool, for the bench's own checks
  function automatic int unsigned pool_bump(input int unsigned pool);
    case (pool)
      0: return 32'(u_alloc.u_root_pool.bump);
      1: return 32'(u_alloc.g_node_pool[1].u_pool.bump);
      2: return 32'(u_alloc.g_node_pool[2].u_pool.bump);
      3: return 32'(u_alloc.g_node_pool[3].u_pool.bump);
      4: return 32'(u_alloc.g_node_pool[4].u_pool.bump);
      5: return 32'(u_alloc.g_node_pool[5].u_pool.bump);
      6: return 32'(u_alloc.g_node_pool[6].u_pool.bump);
      7: return 32'(u_alloc.g_node_pool[7].u_pool.bump);
      8: return 32'(u_alloc.g_node_pool[8].u_pool.bump);
      9: return 32'(u_alloc.g_node_pool[9].u_pool.bump);
      10: return 32'(u_alloc.g_node_pool[10].u_pool.bump);
      default: return 32'(u_alloc.u_result_pool.bump);
    endcase
  endfunction

  function automatic logic [SIZE_CLASSES-1:0] pool_heads(input int unsigned pool);
    case (pool)
      0: return SIZE_CLASSES'(u_alloc.u_root_pool.head_valid);
      1: return SIZE_CLASSES'(u_alloc.g_node_pool[1].u_pool.head_valid);
      2: return SIZE_CLASSES'(u_alloc.g_node_pool[2].u_pool.head_valid);
      3: return SIZE_CLASSES'(u_alloc.g_node_pool[3].u_pool.head_valid);
      4: return SIZE_CLASSES'(u_alloc.g_node_pool[4].u_pool.head_valid);
      5: return SIZE_CLASSES'(u_alloc.g_node_pool[5].u_pool.head_valid);
      6: return SIZE_CLASSES'(u_alloc.g_node_pool[6].u_pool.head_valid);
      7: return SIZE_CLASSES'(u_alloc.g_node_pool[7].u_pool.head_valid);
      8: return SIZE_CLASSES'(u_alloc.g_node_pool[8].u_pool.head_valid);
      9: return SIZE_CLASSES'(u_alloc.g_node_pool[9].u_pool.head_valid);
      10: return SIZE_CLASSES'(u_alloc.g_node_pool[10].u_pool.head_valid);
      default: return SIZE_CLASSES'(u_alloc.u_result_pool.head_valid);
    endcase
  endfunction

  function automatic logic [SIZE_CLASSES-1:0] pool_reserve(input int unsigned pool);
    case (pool)
      1: return SIZE_CLASSES'(u_alloc.g_node_pool[1].u_pool.reserve_valid);
      2: return SIZE_CLASSES'(u_alloc.g_node_pool[2].u_pool.reserve_valid);
      3: return SIZE_CLASSES'(u_alloc.g_node_pool[3].u_pool.reserve_valid);
      4: return SIZE_CLASSES'(u_alloc.g_node_pool[4].u_pool.reserve_valid);
      5: return SIZE_CLASSES'(u_alloc.g_node_pool[5].u_pool.reserve_valid);
      6: return SIZE_CLASSES'(u_alloc.g_node_pool[6].u_pool.reserve_valid);
      7: return SIZE_CLASSES'(u_alloc.g_node_pool[7].u_pool.reserve_valid);
      8: return SIZE_CLASSES'(u_alloc.g_node_pool[8].u_pool.reserve_valid);
      9: return SIZE_CLASSES'(u_alloc.g_node_pool[9].u_pool.reserve_valid);
      10: return SIZE_CLASSES'(u_alloc.g_node_pool[10].u_pool.reserve_valid);
      POOL_RESULT: return SIZE_CLASSES'(u_alloc.u_result_pool.reserve_valid);
      default: return '0;
    endcase
  endfunction

  // Reserve classes a pool holds when whole
  function automatic logic [SIZE_CLASSES-1:0] whole_reserve(input int unsigned pool);
    logic [SIZE_CLASSES-1:0] classes;
    classes = '0;
    for (int unsigned size_class = 0; size_class < SIZE_CLASSES; size_class++) begin
      classes[size_class] = (pool != 0) && (pool == POOL_RESULT || CLASS_SIZE[size_class] <= 66);
    end
    return classes;
  endfunction

  function automatic logic [POOLS-1:0] release_starts();
    logic [POOLS-1:0] starts;
    starts[0] = u_alloc.u_root_pool.defer_pop;
    starts[1] = u_alloc.g_node_pool[1].u_pool.defer_pop;
    starts[2] = u_alloc.g_node_pool[2].u_pool.defer_pop;
    starts[3] = u_alloc.g_node_pool[3].u_pool.defer_pop;
    starts[4] = u_alloc.g_node_pool[4].u_pool.defer_pop;
    starts[5] = u_alloc.g_node_pool[5].u_pool.defer_pop;
    starts[6] = u_alloc.g_node_pool[6].u_pool.defer_pop;
    starts[7] = u_alloc.g_node_pool[7].u_pool.defer_pop;
    starts[8] = u_alloc.g_node_pool[8].u_pool.defer_pop;
    starts[9] = u_alloc.g_node_pool[9].u_pool.defer_pop;
    starts[10] = u_alloc.g_node_pool[10].u_pool.defer_pop;
    starts[POOL_RESULT] = u_alloc.u_result_pool.defer_pop;
    return starts;
  endfunction

  // Count publishing writes and allocator events
  always_ff @(posedge clk) begin
    if (route_cmd.publish) begin
      publishes <= publishes + 1;
    end
    if (alloc_link.req && alloc_link.ack && alloc_link.op == BLOCK_TAKE) begin
      if (alloc_link.granted) begin
        grants <= grants + 1;
        if (alloc_link.from_reserve) begin
          reserve_grants <= reserve_grants + 1;
          reserve_draws[alloc_link.pool] <= reserve_draws[alloc_link.pool] + 1;
        end
      end else begin
        refusals <= refusals + 1;
      end
    end
    if (alloc_link.req && alloc_link.ack && alloc_link.op == BLOCK_CHECK && !alloc_link.granted)
    begin
      refusals <= refusals + 1;
    end
    if (alloc_link.req && alloc_link.ack && alloc_link.op == BLOCK_FREE) begin
      returns <= returns + 1;
    end
    tag_writes <= tag_writes + $countones(alloc_link.mem_req & alloc_link.mem_ack
        & alloc_link.mem_we);
    tag_reads <= tag_reads + $countones(alloc_link.mem_req & alloc_link.mem_ack
        & ~alloc_link.mem_we);
    releases <= releases + $countones(release_starts());
  end

  int unsigned max_errors = 20;
  longint unsigned max_cycles = 50_000_000;
  longint unsigned bench_cycles = 0;

  // Stop at the error limit, reporting the run as failed
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
      if (failed >= max_errors) begin
        $display("stopping at the error limit of %0d", max_errors);
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  endfunction

  // Stop a run that hangs
  always @(posedge clk) begin
    bench_cycles++;
    if (bench_cycles > max_cycles) begin
      $display("FAIL watchdog: bench %0d still running after %0d cycles", MODE, max_cycles);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  function automatic void hang(input string what);
    $display("FAIL %s: engine hung for %0d cycles", what, HANG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  endfunction

  // Keep the prefix bits of an address, with IPv4 in the low 32 bits
  function automatic logic [ADDR_W-1:0] prefix_mask(input family_e family,
                                                    input logic [PREFIX_LEN_W-1:0] length);
    int unsigned width;
    logic [ADDR_W-1:0] family_mask;
    width = (family == FAMILY_V6) ? ADDR_W : V4_ADDR_W;
    family_mask = (family == FAMILY_V6) ? '1 : ADDR_W'({V4_ADDR_W{1'b1}});
    if (length == 0) begin
      return '0;
    end
    return ({ADDR_W{1'b1}} << (width - length)) & family_mask;
  endfunction

  function automatic logic [ADDR_W-1:0] mask_addr(
      input family_e family, input logic [PREFIX_LEN_W-1:0] length, input logic [ADDR_W-1:0] addr);
    return addr & prefix_mask(family, length);
  endfunction

  // Delete reserve of a pool: one block of every class its arrays can take
  function automatic int unsigned model_reserve(input int unsigned pool);
    int unsigned words = 0;
    if (pool == 0) begin
      return 0;
    end
    foreach (CLASS_SIZE[size_class]) begin
      if (pool == POOL_RESULT || CLASS_SIZE[size_class] <= 66) begin
        words += CLASS_SIZE[size_class];
      end
    end
    return words;
  endfunction

  function automatic bit covers(input route_t route, input logic [VRF_W-1:0] vrf,
                                input family_e family, input logic [ADDR_W-1:0] addr);
    return route.vrf == vrf && route.family == family &&
        mask_addr(family, route.length, addr) == route.addr;
  endfunction

  function automatic int find_route(input route_t route);
    foreach (routes[index]) begin
      if (routes[index].vrf == route.vrf && routes[index].family == route.family
          && routes[index].length == route.length && routes[index].addr == route.addr) begin
        return index;
      end
    end
    return -1;
  endfunction

  // Linear longest-prefix scan
  function automatic bit model_lookup(input logic [VRF_W-1:0] vrf, input family_e family,
                                      input logic [ADDR_W-1:0] addr,
                                      output logic [NEXT_HOP_W-1:0] next_hop);
    int best_length = -1;
    next_hop = '0;
    foreach (routes[index]) begin
      if (covers(
              routes[index], vrf, family, addr
          ) && int'(routes[index].length) > best_length) begin
        best_length = routes[index].length;
        next_hop = routes[index].next_hop;
      end
    end
    return best_length >= 0;
  endfunction

  // Table memories, read straight from the RAM models
  function automatic root_t read_root(input int unsigned index);
    return root_t'(u_root.u_ram.backdoor_read(ROOT_INDEX_W'(index)));
  endfunction

  function automatic node7_t read_row(input int unsigned level, input int unsigned addr);
    node7_t row;
    row = '0;
    case (level)
      0: row[NODE_W-1:0] = g_level[0].u_bank.u_ram.backdoor_read(addr);
      1: row[NODE_W-1:0] = g_level[1].u_bank.u_ram.backdoor_read(addr);
      2: row[NODE_W-1:0] = g_level[2].u_bank.u_ram.backdoor_read(addr);
      3: row[NODE_W-1:0] = g_level[3].u_bank.u_ram.backdoor_read(addr);
      4: row[NODE_W-1:0] = g_level[4].u_bank.u_ram.backdoor_read(addr);
      5: row[NODE_W-1:0] = g_level[5].u_bank.u_ram.backdoor_read(addr);
      6: row[NODE_W-1:0] = g_level[6].u_bank.u_ram.backdoor_read(addr);
      7: row = g_level[7].u_bank.u_ram.backdoor_read(addr);
      8: row[NODE_W-1:0] = g_level[8].u_bank.u_ram.backdoor_read(addr);
      9: row[NODE_W-1:0] = g_level[9].u_bank.u_ram.backdoor_read(addr);
      default: row[NODE_W-1:0] = g_level[10].u_bank.u_ram.backdoor_read(addr);
    endcase
    // Level-0 rows are roots and never skip rows
    if (level == 0) begin
      row.skip = 1'b0;
    end
    return row;
  endfunction

  function automatic int unsigned ones(input logic [63:0] bits);
    return $countones(bits);
  endfunction

  function automatic logic [65:0] trie_key_of(input family_e family, input logic [ADDR_W-1:0] addr);
    return (family == FAMILY_V6) ? addr[127:62] : {5'b0, addr[31:0], 29'b0};
  endfunction

  function automatic int unsigned chunk_at(input logic [65:0] trie_key, input int unsigned level);
    return (level < LEVELS) ? int'(trie_key[65-6*level-:6]) : 0;
  endfunction

  // Pass a skip row: check its format, and give the target level, or -1 when the key leaves it
  function automatic int pass_skip(input node7_t row, input int unsigned level,
                                   input logic [65:0] trie_key, output int unsigned target);
    skip_t fields;
    fields = skip_t'(row.node);
    target = fields.target;
    check(fields.levels >= 1 && fields.levels <= SKIP_MAX_LEVELS
          && level + fields.levels <= LEVELS - 1 && level >= 1, $sformatf(
          "skip row at level %0d passes %0d levels", level, fields.levels));
    for (int unsigned index = 0; index < fields.levels; index++) begin
      if (chunk_at(trie_key, level + index) != int'(fields.key[53-6*index-:6])) begin
        return -1;
      end
    end
    return int'(level + fields.levels);
  endfunction

  // Walk an IPv6 address down to its level-7 node, if the trie reaches it
  function automatic bit find_level7(input logic [VRF_W-1:0] vrf, input logic [ADDR_W-1:0] addr,
                                     output node7_t found);
    root_t root;
    logic [65:0] trie_key;
    int unsigned ptr;
    node7_t row;
    int unsigned chunk;
    int level;
    found = '0;
    root  = read_root({FAMILY_V6, vrf});
    if (!root.valid) begin
      return 1'b0;
    end
    trie_key = addr[127:62];
    ptr = root.ptr;
    level = 0;
    while (level < SLASH48_LEVEL) begin
      row = read_row(level, ptr);
      if (row.skip) begin
        level = pass_skip(row, level, trie_key, ptr);
        if (level < 0 || level > SLASH48_LEVEL) begin
          return 1'b0;
        end
        continue;
      end
      chunk = chunk_at(trie_key, level);
      if (!row.node.ext_bitmap[chunk]) begin
        return 1'b0;
      end
      ptr = row.node.child_base + ones(row.node.ext_bitmap & ((64'd1 << chunk) - 1));
      level++;
    end
    found = read_row(SLASH48_LEVEL, ptr);
    return !found.skip;
  endfunction

  function automatic int unsigned slash48_count(input logic [VRF_W-1:0] vrf,
                                                input logic [ADDR_W-1:0] addr);
    node7_t node;
    if (!find_level7(vrf, addr, node)) begin
      return 0;
    end
    return ones(node.slash48_bitmap);
  endfunction

  function automatic bit level7_reached(input logic [VRF_W-1:0] vrf, input logic [ADDR_W-1:0] addr);
    node7_t node;
    return find_level7(vrf, addr, node);
  endfunction

  // Independent trie walk over the stored tables, passing skip rows as a lookup does
  function automatic bit trie_lookup(input logic [VRF_W-1:0] vrf, input family_e family,
                                     input logic [ADDR_W-1:0] addr,
                                     output logic [NEXT_HOP_W-1:0] next_hop);
    root_t root;
    logic [65:0] trie_key;
    int unsigned ptr;
    bit found;
    int unsigned best;
    node7_t row;
    node_t node;
    int unsigned chunk;
    int level;
    root = read_root({family, vrf});
    next_hop = '0;
    if (!root.valid) begin
      return 1'b0;
    end
    trie_key = trie_key_of(family, addr);
    ptr = root.ptr;
    found = 1'b0;
    best = 0;
    level = 0;
    while (level < LEVELS) begin
      row = read_row(level, ptr);
      if (row.skip) begin
        level = pass_skip(row, level, trie_key, ptr);
        if (level < 0) begin
          break;
        end
        continue;
      end
      node  = row.node;
      chunk = chunk_at(trie_key, level);
      if (level == LEVELS - 1 && node.ext_bitmap[chunk]) begin
        found = 1'b1;
        best = node.result_base + ones(64'(node.int_bitmap)) +
            ones(node.ext_bitmap & ((64'd1 << chunk) - 1));
        break;
      end
      for (int relative = 5; relative >= 0; relative--) begin
        int unsigned position;
        position = (1 << relative) - 1 + (chunk >> (6 - relative));
        if (node.int_bitmap[position]) begin
          found = 1'b1;
          best  = node.result_base + ones(64'(node.int_bitmap) & ((64'd1 << position) - 1));
          break;
        end
      end
      // A /48 outranks the level-7 internal prefixes, and its result follows them
      if (level == SLASH48_LEVEL && row.slash48_bitmap[chunk]) begin
        found = 1'b1;
        best = node.result_base + ones(64'(node.int_bitmap)) +
            ones(row.slash48_bitmap & ((64'd1 << chunk) - 1));
      end
      if (level == LEVELS - 1 || !node.ext_bitmap[chunk]) begin
        break;
      end
      ptr = node.child_base + ones(node.ext_bitmap & ((64'd1 << chunk) - 1));
      level++;
    end
    if (found) begin
      next_hop = u_result.u_ram.backdoor_read(best);
    end
    return found;
  endfunction

  function automatic void check_lookup(input logic [VRF_W-1:0] vrf, input family_e family,
                                       input logic [ADDR_W-1:0] addr);
    logic [NEXT_HOP_W-1:0] expected;
    logic [NEXT_HOP_W-1:0] actual;
    bit expected_hit;
    bit actual_hit;
    expected_hit = model_lookup(vrf, family, addr, expected);
    actual_hit   = trie_lookup(vrf, family, addr, actual);
    check(expected_hit == actual_hit && expected == actual, $sformatf(
          "lookup vrf %0d family %0d addr %h: trie %0d/%h model %0d/%h",
          vrf,
          family,
          addr,
          actual_hit,
          actual,
          expected_hit,
          expected
          ));
  endfunction

  function automatic logic [ADDR_W-1:0] last_addr(input route_t route);
    logic [ADDR_W-1:0] family_mask;
    family_mask = (route.family == FAMILY_V6) ? '1 : ADDR_W'({V4_ADDR_W{1'b1}});
    return route.addr | (~prefix_mask(route.family, route.length) & family_mask);
  endfunction

  // Look up the first and last address of every route and random addresses near them
  function automatic void check_all(input int unsigned random_per_route);
    foreach (routes[index]) begin
      check_lookup(routes[index].vrf, routes[index].family, routes[index].addr);
      check_lookup(routes[index].vrf, routes[index].family, last_addr(routes[index]));
      for (int unsigned count = 0; count < random_per_route; count++) begin
        logic [ADDR_W-1:0] addr;
        addr = routes[index].addr ^
            {$urandom, $urandom, $urandom, $urandom} >> $urandom_range(127, 0);
        if (routes[index].family == FAMILY_V4) begin
          addr[ADDR_W-1:V4_ADDR_W] = '0;
        end
        check_lookup(routes[index].vrf, routes[index].family, addr);
      end
    end
  endfunction

  function automatic cmd_t route_command(input opcode_e opcode, input route_t route);
    cmd_t command;
    command = '0;
    command.opcode = opcode;
    command.vrf = route.vrf;
    command.family = route.family;
    command.length = route.length;
    command.next_hop = route.next_hop;
    command.addr = route.addr;
    return command;
  endfunction

  // Hand a command to the engine
  task automatic send(input cmd_t command);
    int unsigned wait_cycles;
    @(negedge clk);
    route_cmd.valid = 1'b1;
    route_cmd.cmd = command;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > HANG_CYCLES) begin
        hang("command not accepted");
      end
    end while (!route_cmd.ready);
    @(negedge clk);
    route_cmd.valid = 1'b0;
    route_cmd.cmd   = cmd_t'($urandom);
  endtask

  // Run one command and count its cycles and publishing writes
  task automatic execute(input cmd_t command, output logic complete, output status_e status,
                         output int unsigned cycles, output int unsigned published);
    int unsigned publishes_before;
    publishes_before = publishes;
    send(command);
    cycles = 1;
    while (!route_cmd.done) begin
      @(negedge clk);
      cycles++;
      if (cycles > HANG_CYCLES) begin
        hang("command not completed");
      end
    end
    complete = route_cmd.done;
    status   = route_cmd.status;
    @(posedge clk);
    #0;
    published = publishes - publishes_before;
  endtask

  // Run one command and compare its status
  task automatic run_command(input opcode_e opcode, input route_t route, input status_e expected,
                             input string what);
    logic complete;
    status_e status;
    int unsigned cycles;
    int unsigned published;
    execute(route_command(opcode, route), complete, status, cycles, published);
    check(
        complete && status == expected, $sformatf(
        "%s: status %s, expected %s after %0d cycles", what, status.name(), expected.name(), cycles
        ));
    check(cycles <= UPDATE_LIMIT, $sformatf("%s: %0d cycles", what, cycles));
    check(published == ((expected == ST_OK) ? 1 : 0), $sformatf(
          "%s: %0d publishing writes", what, published));
    // Time the skip row work, taking the kind of command from the engine for the figures only
    if (expected == ST_OK && u_rupd.skip_mode == fhd_rupd_pkg::SKIP_SPLIT) begin
      splits++;
      split_slowest = (cycles > split_slowest) ? cycles : split_slowest;
    end else if (expected == ST_OK && u_rupd.skip_mode != fhd_rupd_pkg::SKIP_NONE) begin
      merges++;
      merge_slowest = (cycles > merge_slowest) ? cycles : merge_slowest;
    end
    if (opcode != OP_ROUTE_REPLACE && expected == ST_OK) begin
      busy_cycles += cycles;
      timed_commands++;
      if (cycles > slowest) begin
        slowest = cycles;
      end
    end
  endtask

  // Insert a route and update the model by the expected outcome
  task automatic insert(input route_t route, input bit space_may_fail);
    route_t stored;
    int index;
    stored = route;
    stored.addr = mask_addr(route.family, route.length, route.addr);
    index = find_route(stored);
    if (index >= 0) begin
      run_command(OP_ROUTE_INSERT, route, ST_EXISTS, "insert present");
    end else if (space_may_fail) begin
      insert_small(route, stored);
    end else begin
      run_command(
          OP_ROUTE_INSERT, route, ST_OK, $sformatf(
          "insert vrf %0d family %0d /%0d %h", route.vrf, route.family, route.length, route.addr));
      routes.push_back(stored);
    end
  endtask

  // Insert that may run out of space, as pools are small
  task automatic insert_small(input route_t route, input route_t stored);
    logic complete;
    status_e status;
    int unsigned cycles;
    int unsigned published;
    execute(route_command(OP_ROUTE_INSERT, route), complete, status, cycles, published);
    check(complete && status inside {ST_OK, ST_NO_SPACE}, $sformatf(
          "small-pool insert: status %s", status.name()));
    check(published == ((status == ST_OK) ? 1 : 0), $sformatf(
          "small-pool insert: %0d publishing writes", published));
    if (status == ST_OK) begin
      routes.push_back(stored);
      busy_cycles += cycles;
      timed_commands++;
      if (cycles > slowest) begin
        slowest = cycles;
      end
    end
  endtask

  // Delete a route, or expect NOT_FOUND when the model does not hold it
  task automatic delete_route(input route_t route);
    route_t stored;
    int index;
    stored = route;
    stored.addr = mask_addr(route.family, route.length, route.addr);
    index = find_route(stored);
    if (index >= 0) begin
      run_command(
          OP_ROUTE_DELETE, route, ST_OK, $sformatf(
          "delete vrf %0d family %0d /%0d %h", route.vrf, route.family, route.length, route.addr));
      routes.delete(index);
      deletes++;
    end else begin
      run_command(OP_ROUTE_DELETE, route, ST_NOT_FOUND, $sformatf(
                  "delete absent vrf %0d family %0d /%0d %h",
                  route.vrf,
                  route.family,
                  route.length,
                  route.addr
                  ));
    end
  endtask

  // Delete every model route of a VRF and family in random order, checking lookups as it goes
  task automatic delete_all(input logic [VRF_W-1:0] vrf, input family_e family,
                            input int unsigned check_every);
    route_t doomed[$];
    foreach (routes[index]) begin
      if (routes[index].vrf == vrf && routes[index].family == family) begin
        doomed.push_back(routes[index]);
      end
    end
    doomed.shuffle();
    foreach (doomed[index]) begin
      delete_route(doomed[index]);
      if ((index + 1) % check_every == 0) begin
        check_all(1);
      end
    end
    check_lookup(vrf, family, '0);
    check_lookup(vrf, family, ~'0);
  endtask

  task automatic replace(input route_t route);
    route_t stored;
    int index;
    stored = route;
    stored.addr = mask_addr(route.family, route.length, route.addr);
    index = find_route(stored);
    if (index >= 0) begin
      run_command(OP_ROUTE_REPLACE, route, ST_OK, "replace present");
      routes[index].next_hop = route.next_hop;
    end else begin
      run_command(OP_ROUTE_REPLACE, route, ST_NOT_FOUND, "replace absent");
    end
  endtask

  // Count the words of every reachable block and compare with the free counts
  task automatic check_pools();
    int unsigned live[POOLS];
    int unsigned pending_level[$];
    int unsigned pending_addr[$];
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      live[pool] = 0;
    end
    for (int unsigned index = 0; index < ROOT_ROWS; index++) begin
      root_t root;
      root = read_root(index);
      if (root.valid) begin
        live[0] += 1;
        pending_level.push_back(0);
        pending_addr.push_back(root.ptr);
      end
    end
    while (pending_level.size() != 0) begin
      int unsigned level;
      int unsigned addr;
      int unsigned results;
      int unsigned children;
      node7_t row;
      node_t node;
      level = pending_level.pop_front();
      addr = pending_addr.pop_front();
      row = read_row(level, addr);
      node = row.node;
      // A skip row's target sits in a one-row block of its own
      if (row.skip) begin
        skip_t fields;
        fields = skip_t'(row.node);
        if (level + fields.levels < LEVELS) begin
          live[level+fields.levels] += 1;
          pending_level.push_back(level + fields.levels);
          pending_addr.push_back(fields.target);
        end
        continue;
      end
      results = ones(64'(node.int_bitmap));
      children = ones(node.ext_bitmap);
      if (level == LEVELS - 1) begin
        results += children;
        children = 0;
      end
      if (level == SLASH48_LEVEL) begin
        results += ones(row.slash48_bitmap);
      end
      if (level == SLASH48_LEVEL + 1) begin
        check(!node.int_bitmap[0], $sformatf("level-8 node %0d holds a /48", addr));
      end
      if (results != 0) begin
        live[POOL_RESULT] += class_size(class_of(BLOCK_WORDS_W'(results)));
      end
      if (children != 0) begin
        live[level+1] += class_size(class_of(BLOCK_WORDS_W'(children)));
        for (int unsigned child = 0; child < children; child++) begin
          pending_level.push_back(level + 1);
          pending_addr.push_back(node.child_base + child);
        end
      end
    end
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      check(stat.pool_free[pool] + live[pool] + model_reserve(pool) == TB_POOL_ROWS[pool],
            $sformatf(
            "pool %0d: %0d free, %0d reachable and %0d reserve of %0d words",
            pool,
            stat.pool_free[pool],
            live[pool],
            model_reserve(
                pool
            ),
            TB_POOL_ROWS[pool]
            ));
      $display("pool %0d: %0d free, %0d reachable, %0d reserve, %0d words", pool,
               stat.pool_free[pool], live[pool], model_reserve(pool), TB_POOL_ROWS[pool]);
    end
  endtask

  // Canonical form. The model's rows per level come from the prefix list alone: a node exists
  // where a route's path passes, it is regular at level 0, with a prefix or with two children,
  // and every other node is part of a chain that takes one skip row at its top.
  typedef bit [74:0] node_key_t;

  function automatic int unsigned route_level(input route_t route);
    int unsigned length;
    if (route.family == FAMILY_V6 && route.length == 48) begin
      return SLASH48_LEVEL;
    end
    length = (route.family == FAMILY_V6) ? route.length : route.length + V4_KEY_OFFSET;
    return (length / STRIDE > LEVELS - 1) ? LEVELS - 1 : length / STRIDE;
  endfunction

  function automatic node_key_t node_key(input route_t route, input int unsigned level);
    logic [59:0] path;
    path = trie_key_of(route.family, route.addr) >> 6;
    path = path & ~({60{1'b1}} >> (6 * level));
    return {route.vrf, route.family, 4'(level), path};
  endfunction

  function automatic node_key_t parent_key(input node_key_t key);
    int unsigned level;
    logic [59:0] path;
    level = key[63:60] - 1;
    path  = key[59:0] & ~({60{1'b1}} >> (6 * level));
    return {key[74:64], 4'(level), path};
  endfunction

  function automatic void model_rows(output int unsigned rows[LEVELS]);
    bit exists[node_key_t];
    bit prefix[node_key_t];
    int unsigned children[node_key_t];
    for (int unsigned level = 0; level < LEVELS; level++) begin
      rows[level] = 0;
    end
    foreach (routes[index]) begin
      int unsigned last;
      last = route_level(routes[index]);
      for (int unsigned level = 0; level <= last; level++) begin
        exists[node_key(routes[index], level)] = 1'b1;
      end
      prefix[node_key(routes[index], last)] = 1'b1;
    end
    foreach (exists[key]) begin
      if (key[63:60] != 0) begin
        children[parent_key(key)] += 1;
      end
    end
    foreach (exists[key]) begin
      if (model_regular(key, prefix, children)) begin
        rows[key[63:60]]++;
      end else if (model_regular(parent_key(key), prefix, children)) begin
        rows[key[63:60]]++;
      end
    end
  endfunction

  function automatic bit model_regular(input node_key_t key, ref bit prefix[node_key_t],
                                       ref int unsigned children[node_key_t]);
    return key[63:60] == 0 || prefix.exists(key) || (children.exists(key) && children[key] >= 2);
  endfunction

  // Rows per level in the node memories, with the format of every row checked on the way
  function automatic void stored_rows(output int unsigned rows[LEVELS]);
    int unsigned pending_level[$];
    int unsigned pending_addr[$];
    for (int unsigned level = 0; level < LEVELS; level++) begin
      rows[level] = 0;
    end
    for (int unsigned index = 0; index < ROOT_ROWS; index++) begin
      root_t root;
      root = read_root(index);
      if (root.valid) begin
        pending_level.push_back(0);
        pending_addr.push_back(root.ptr);
      end
    end
    while (pending_level.size() != 0) begin
      int unsigned level;
      int unsigned addr;
      int unsigned prefixes;
      int unsigned children;
      node7_t row;
      level = pending_level.pop_front();
      addr = pending_addr.pop_front();
      row = read_row(level, addr);
      rows[level]++;
      if (row.skip) begin
        skip_t fields;
        node7_t target;
        fields = skip_t'(row.node);
        check(level >= 1 && fields.levels >= 1 && level + fields.levels < LEVELS, $sformatf(
              "skip row at level %0d passing %0d levels", level, fields.levels));
        check((fields.key & ~({54{1'b1}} << (54 - 6 * fields.levels))) == '0 && row.slash48_bitmap == '0,
              $sformatf("skip row at level %0d has stray bits", level));
        if (level + fields.levels < LEVELS) begin
          target = read_row(level + fields.levels, fields.target);
          check(!target.skip, $sformatf("skip row at level %0d targets a skip row", level));
          pending_level.push_back(level + fields.levels);
          pending_addr.push_back(fields.target);
        end
        continue;
      end
      prefixes = ones(64'(row.node.int_bitmap)) + ones(row.slash48_bitmap);
      children = ones(row.node.ext_bitmap);
      if (level == LEVELS - 1) begin
        prefixes += children;
        children = 0;
      end
      check(level == 0 || prefixes != 0 || children >= 2, $sformatf(
            "level-%0d node %0d has %0d prefixes and %0d children", level, addr, prefixes, children));
      for (int unsigned child = 0; child < children; child++) begin
        pending_level.push_back(level + 1);
        pending_addr.push_back(row.node.child_base + child);
      end
    end
  endfunction

  // Compare the rows in the node memories with the canonical trie of the model's routes
  function automatic void check_canonical(input string what);
    int unsigned expected[LEVELS];
    int unsigned actual[LEVELS];
    string detail;
    bit same;
    model_rows(expected);
    stored_rows(actual);
    same = 1'b1;
    detail = "";
    for (int unsigned level = 0; level < LEVELS; level++) begin
      same = same && expected[level] == actual[level];
      detail = {detail, $sformatf(" %0d/%0d", actual[level], expected[level])};
    end
    check(same, $sformatf("%s: rows per level, stored/canonical:%s", what, detail));
  endfunction

  // Random routes, clustered so that they share nodes
  logic [ADDR_W-1:0] bases[8];

  function automatic route_t random_route(input int unsigned vrfs);
    route_t route;
    int unsigned pick;
    route.vrf = VRF_W'($urandom_range(vrfs - 1, 0));
    route.family = family_e'($urandom_range(1, 0));
    route.next_hop = NEXT_HOP_W'($urandom);
    pick = $urandom_range(99, 0);
    if (route.family == FAMILY_V4) begin
      if (pick < 10) begin
        route.length = PREFIX_LEN_W'($urandom_range(MAX_V4_LENGTH, 0));
      end else if (pick < 30) begin
        route.length = PREFIX_LEN_W'($urandom_range(MAX_V4_LENGTH, 25));
      end else begin
        route.length = PREFIX_LEN_W'($urandom_range(24, 16));
      end
      route.addr = {
        96'b0,
        bases[$urandom_range(
            3, 0
        )][31:0] ^ 32'($urandom_range(
            255, 0
        ) << 8) ^ 32'($urandom_range(
            255, 0
        ))
      };
    end else begin
      if (pick < 10) begin
        route.length = PREFIX_LEN_W'($urandom_range(MAX_V6_LENGTH, 0));
      end else if (pick < 30) begin
        route.length = PREFIX_LEN_W'($urandom_range(MAX_V6_LENGTH, 57));
      end else if (pick < 50) begin
        route.length = PREFIX_LEN_W'(48);
      end else begin
        route.length = PREFIX_LEN_W'($urandom_range(48, 32));
      end
      route.addr = bases[4+$urandom_range(3, 0)] ^ ({$urandom, $urandom} << 62) ^
          (128'($urandom_range(15, 0)) << 80);
    end
    return route;
  endfunction

  // Routes crowded into a few IPv4 nodes, so result arrays grow and leave holes behind
  function automatic route_t crowded_route();
    route_t route;
    route.vrf = VRF_W'($urandom_range(1, 0));
    route.family = FAMILY_V4;
    route.next_hop = NEXT_HOP_W'($urandom);
    if ($urandom_range(9, 0) == 0) begin
      route.length = PREFIX_LEN_W'($urandom_range(MAX_V4_LENGTH, 0));
      route.addr   = {96'b0, $urandom};
    end else begin
      route.length = PREFIX_LEN_W'($urandom_range(30, 19));
      route.addr   = {96'b0, bases[$urandom_range(1, 0)][31:16], 16'($urandom)};
    end
    return route;
  endfunction

  function automatic route_t make_route(input logic [VRF_W-1:0] vrf, input family_e family,
                                        input int unsigned length, input logic [ADDR_W-1:0] addr);
    route_t route;
    route.vrf = vrf;
    route.family = family;
    route.length = PREFIX_LEN_W'(length);
    route.addr = addr;
    route.next_hop = NEXT_HOP_W'($urandom);
    return route;
  endfunction

  task automatic report_progress(input string phase_name);
    $display("%s: %0d routes, %0d passed, %0d failed, mean update %0d cycles, slowest %0d",
             phase_name, routes.size(), passed, failed,
             (timed_commands != 0) ? busy_cycles / timed_commands : 0, slowest);
    $fflush();
  endtask

  // Directed boundary cases
  task automatic directed_tests();
    logic [ADDR_W-1:0] addr;
    $display("directed: every IPv4 length on one address");
    addr = {96'b0, 32'hc0a8_8137};
    for (int unsigned length = 0; length <= MAX_V4_LENGTH; length++) begin
      insert(make_route(10'd5, FAMILY_V4, length, addr), 1'b0);
    end
    check_all(4);
    report_progress("directed IPv4");

    $display("directed: every IPv6 length on one address");
    addr = 128'h2001_0db8_85a3_1234_fedc_ba98_7654_3210;
    for (int length = MAX_V6_LENGTH; length >= 0; length--) begin
      insert(make_route(10'd5, FAMILY_V6, length, addr), 1'b0);
    end
    check_all(4);
    report_progress("directed IPv6");

    $display("directed: duplicates, replaces and deletes");
    insert(make_route(10'd5, FAMILY_V4, 24, {96'b0, 32'hc0a8_81ff}), 1'b0);
    insert(make_route(10'd5, FAMILY_V6, 66, addr ^ 128'h1), 1'b0);
    replace(make_route(10'd5, FAMILY_V4, 0, '0));
    replace(make_route(10'd5, FAMILY_V4, 32, {96'b0, 32'hc0a8_8137}));
    replace(make_route(10'd5, FAMILY_V6, 66, addr));
    replace(make_route(10'd5, FAMILY_V6, 65, ~addr));
    replace(make_route(10'd6, FAMILY_V6, 0, '0));
    replace(make_route(10'd5, FAMILY_V4, 31, {96'b0, 32'h0a00_0000}));
    check_all(4);
    report_progress("directed commands");

    $display("directed: a full level-10 node and a full child array");
    addr = 128'h3fff_0000_1111_2220_0000_0000_0000_0000;
    for (int unsigned value = 0; value < 64; value++) begin
      insert(make_route(10'd7, FAMILY_V6, 66, addr | (128'(value) << 62)), 1'b0);
    end
    for (int unsigned length = 60; length < 66; length++) begin
      for (int unsigned value = 0; value < (1 << (length - 60)); value++) begin
        insert(make_route(10'd7, FAMILY_V6, length, addr | (128'(value) << (128 - length))), 1'b0);
      end
    end
    insert(make_route(10'd7, FAMILY_V6, 61, addr), 1'b0);
    for (int unsigned value = 0; value < 64; value++) begin
      insert(make_route(10'd8, FAMILY_V4, 29, {96'b0, 32'h0a0b_0000 | (32'(value) << 3)}), 1'b0);
    end
    check_all(2);
    report_progress("directed full nodes");
  endtask

  // Level-7 /48 bitmap: a lone /48, a /48 above longer routes, a full level-7 array
  task automatic slash48_tests();
    logic [ADDR_W-1:0] addr;
    route_t route;
    $display("slash48: a lone /48 in an empty VRF");
    addr = 128'h2001_0db8_4840_0000 << 64;
    insert(make_route(10'd40, FAMILY_V6, 48, addr), 1'b0);
    check_all(8);
    check(slash48_count(10'd40, addr) == 1, "lone /48 held in its level-7 node");
    insert(make_route(10'd40, FAMILY_V6, 48, addr | (128'h1 << 80)), 1'b0);
    insert(make_route(10'd40, FAMILY_V6, 47, addr), 1'b0);
    insert(make_route(10'd40, FAMILY_V6, 42, addr), 1'b0);
    check_all(8);
    report_progress("slash48 lone");

    $display("slash48: a /48 whose level-8 child holds /49 to /53");
    addr = 128'h2001_0db8_4840_0100 << 64;
    for (int unsigned length = 49; length <= 53; length++) begin
      insert(make_route(10'd41, FAMILY_V6, length, addr), 1'b0);
    end
    insert(make_route(10'd41, FAMILY_V6, 56, addr), 1'b0);
    insert(make_route(10'd41, FAMILY_V6, 48, addr), 1'b0);
    check_all(8);
    delete_route(make_route(10'd41, FAMILY_V6, 49, addr));
    delete_route(make_route(10'd41, FAMILY_V6, 53, addr));
    check_all(8);
    delete_route(make_route(10'd41, FAMILY_V6, 48, addr));
    check_all(8);
    insert(make_route(10'd41, FAMILY_V6, 48, addr), 1'b0);
    for (int unsigned length = 50; length <= 52; length++) begin
      delete_route(make_route(10'd41, FAMILY_V6, length, addr));
    end
    delete_route(make_route(10'd41, FAMILY_V6, 56, addr));
    check_all(8);
    check(slash48_count(10'd41, addr) == 1, "/48 kept after its level-8 child went");
    delete_route(make_route(10'd41, FAMILY_V6, 48, addr));
    check(!read_root({FAMILY_V6, 10'd41}).valid, "VRF 41 root cleared");
    report_progress("slash48 with children");

    $display("slash48: a level-7 node removed only when all three bitmaps clear");
    addr = 128'h2001_0db8_4840_0200 << 64;
    insert(make_route(10'd42, FAMILY_V6, 32, addr), 1'b0);
    insert(make_route(10'd42, FAMILY_V6, 48, addr), 1'b0);
    insert(make_route(10'd42, FAMILY_V6, 44, addr), 1'b0);
    insert(make_route(10'd42, FAMILY_V6, 60, addr), 1'b0);
    delete_route(make_route(10'd42, FAMILY_V6, 44, addr));
    delete_route(make_route(10'd42, FAMILY_V6, 60, addr));
    check_all(8);
    check(slash48_count(10'd42, addr) == 1, "level-7 node kept for its /48");
    delete_route(make_route(10'd42, FAMILY_V6, 48, addr));
    check(!level7_reached(10'd42, addr), "empty level-7 node unlinked");
    check_all(8);
    delete_route(make_route(10'd42, FAMILY_V6, 32, addr));
    report_progress("slash48 removal");

    $display("slash48: a level-7 node grown to 127 results and emptied");
    addr = 128'h2001_0db8_4840_0300 << 64;
    for (int unsigned value = 0; value < 64; value++) begin
      insert(make_route(10'd43, FAMILY_V6, 48, addr | (128'(value) << 80)), 1'b0);
    end
    for (int unsigned length = 42; length < 48; length++) begin
      for (int unsigned value = 0; value < (1 << (length - 42)); value++) begin
        insert(make_route(10'd43, FAMILY_V6, length, addr | (128'(value) << (128 - length))), 1'b0);
      end
    end
    insert(make_route(10'd43, FAMILY_V6, 64, addr | (128'h3f << 80)), 1'b0);
    check_all(2);
    check(slash48_count(10'd43, addr) == 64, "64 /48 routes in one level-7 node");
    report_progress("slash48 full node");
    delete_all(10'd43, FAMILY_V6, 16);
    check(!read_root({FAMILY_V6, 10'd43}).valid, "VRF 43 root cleared");
    report_progress("slash48 emptied");
  endtask

  // Set the six key bits of one level in an IPv6 address
  function automatic logic [ADDR_W-1:0] with_chunk(input logic [ADDR_W-1:0] addr,
                                                   input int unsigned level,
                                                   input int unsigned value);
    logic [ADDR_W-1:0] result;
    result = addr;
    result[127-6*level-:6] = 6'(value);
    return result;
  endfunction

  // Check lookups, the canonical form and, after the deferred release, every pool
  task automatic settle(input string what);
    check_all(2);
    check_canonical(what);
    repeat (150) @(posedge clk);
    check_pools();
  endtask

  // Insert and delete that keep the canonical form checked after each command
  task automatic insert_checked(input route_t route, input string what);
    insert(route, 1'b0);
    check_canonical(what);
    check_all(1);
  endtask

  task automatic delete_checked(input route_t route, input string what);
    delete_route(route);
    check_canonical(what);
    check_all(1);
  endtask

  // Splits at every position of a skip row, and the merges that undo them
  task automatic skip_tests();
    logic [ADDR_W-1:0] base;
    logic [ADDR_W-1:0] other;
    int unsigned splits_before;
    int unsigned merges_before;
    base = 128'h2001_0db8_7a5c_3e91_c4d2_0000_0000_0000;
    for (int unsigned level = 1; level < LEVELS; level++) begin
      base = with_chunk(base, level, 7 * level + 3);
    end

    $display("skip: the longest skip row, a lone /66 from level 1 to level 10");
    insert_checked(make_route(10'd100, FAMILY_V6, 66, base), "lone /66");
    settle("lone /66");
    check(read_row(1, read_row(0, read_root({FAMILY_V6, 10'd100}).ptr)
          .node.child_base).skip, "lone /66 passes levels 1 to 9 in one skip row");
    report_progress("skip longest");

    $display("skip: split where the key leaves the chain, at every level, and merge back");
    for (int unsigned level = 1; level < LEVELS - 1; level++) begin
      splits_before = splits;
      merges_before = merges;
      other = with_chunk(base, level, 60 - level);
      insert_checked(make_route(10'd100, FAMILY_V6, 66, other), $sformatf("split at level %0d",
                                                                          level));
      check(splits == splits_before + 1, $sformatf("level %0d insert split a skip row", level));
      delete_checked(make_route(10'd100, FAMILY_V6, 66, other), $sformatf("merge at level %0d",
                                                                          level));
      check(merges == merges_before + 1, $sformatf("level %0d delete merged a chain", level));
      settle($sformatf("split and merge at level %0d", level));
    end
    report_progress("skip key splits");

    $display("skip: a prefix that ends inside the chain, at every level, and merge back");
    for (int unsigned length = 6; length < 60; length += 5) begin
      splits_before = splits;
      insert_checked(make_route(10'd100, FAMILY_V6, length, base), $sformatf(
                     "prefix /%0d inside the chain", length));
      check(length == 48 || splits == splits_before + 1, $sformatf("/%0d split a skip row",
                                                                   length));
      delete_checked(make_route(10'd100, FAMILY_V6, length, base), $sformatf(
                     "prefix /%0d deleted", length));
      settle($sformatf("prefix /%0d", length));
    end
    report_progress("skip prefix splits");

    $display("skip: splits below a split, then deletes in both orders");
    for (int unsigned round = 0; round < 2; round++) begin
      route_t added[$];
      added.push_back(make_route(10'd101, FAMILY_V6, 66, base));
      added.push_back(make_route(10'd101, FAMILY_V6, 66, with_chunk(base, 5, 1)));
      added.push_back(make_route(10'd101, FAMILY_V6, 66, with_chunk(base, 8, 2)));
      added.push_back(make_route(10'd101, FAMILY_V6, 30, base));
      added.push_back(make_route(10'd101, FAMILY_V6, 54, base));
      added.push_back(make_route(10'd101, FAMILY_V6, 0, base));
      added.push_back(make_route(10'd101, FAMILY_V6, 66, with_chunk(base, 1, 9)));
      added.push_back(make_route(10'd101, FAMILY_V6, 12, base));
      foreach (added[index]) begin
        insert_checked(added[index], $sformatf("nested insert %0d", index));
      end
      if (round == 1) begin
        added.shuffle();
      end
      foreach (added[index]) begin
        delete_checked(added[index], $sformatf("nested delete %0d", index));
      end
      check(!read_root({FAMILY_V6, 10'd101}).valid, "VRF 101 root cleared");
      settle("nested splits");
    end
    report_progress("skip nested");

    $display("skip: merges with a regular node between prefixes and no skip row near");
    insert_checked(make_route(10'd102, FAMILY_V6, 6, base), "level-1 prefix");
    insert_checked(make_route(10'd102, FAMILY_V6, 12, base), "level-2 prefix");
    insert_checked(make_route(10'd102, FAMILY_V6, 18, base), "level-3 prefix");
    delete_checked(make_route(10'd102, FAMILY_V6, 12, base), "merge a lone level-2 node");
    insert_checked(make_route(10'd102, FAMILY_V6, 18, with_chunk(base, 2, 33)), "second child");
    insert_checked(make_route(10'd102, FAMILY_V6, 12, base), "level-2 prefix again");
    delete_checked(make_route(10'd102, FAMILY_V6, 12, base), "level-2 node keeps two children");
    delete_checked(make_route(10'd102, FAMILY_V6, 18, with_chunk(base, 2, 33)),
                   "merge a two-child node that keeps a regular child");
    settle("merges with neither");
    delete_all(10'd102, FAMILY_V6, 1);
    settle("VRF 102 emptied");
    report_progress("skip neither");

    $display("skip: a node at level 3 with a regular child and a chain, below a skip row");
    other = with_chunk(base, 3, 44);
    insert_checked(make_route(10'd103, FAMILY_V6, 66, base), "chain to level 10");
    insert_checked(make_route(10'd103, FAMILY_V6, 24, other), "level-3 split, regular child");
    settle("level-3 node with a chain and a regular child");
    delete_checked(make_route(10'd103, FAMILY_V6, 24, other), "delete the route under A");
    settle("chain absorbed through the level-3 node");
    insert_checked(make_route(10'd103, FAMILY_V6, 24, base), "prefix inside the chain");
    delete_checked(make_route(10'd103, FAMILY_V6, 66, base), "delete the route under B");
    settle("merge keeps a regular level-4 child");
    insert_checked(make_route(10'd103, FAMILY_V6, 24, other), "level-3 split beside /24");
    delete_checked(make_route(10'd103, FAMILY_V6, 24, base), "copy the regular survivor");
    settle("regular survivor copied into a one-row block");
    delete_all(10'd103, FAMILY_V6, 1);
    check(!read_root({FAMILY_V6, 10'd103}).valid, "VRF 103 root cleared");
    report_progress("skip level-3 merges");

    $display("skip: a skip row at level 7 beside a /48");
    insert_checked(make_route(10'd104, FAMILY_V6, 36, base), "level-6 prefix");
    insert_checked(make_route(10'd104, FAMILY_V6, 66, base), "skip row from level 7");
    insert_checked(make_route(10'd104, FAMILY_V6, 48, with_chunk(base, 7, 12)),
                   "/48 beside the chain");
    insert_checked(make_route(10'd104, FAMILY_V6, 48, base), "/48 inside the chain");
    check(slash48_count(10'd104, base) == 2, "level-7 node holds two /48 routes");
    delete_checked(make_route(10'd104, FAMILY_V6, 48, with_chunk(base, 7, 12)), "/48 removed");
    delete_checked(make_route(10'd104, FAMILY_V6, 48, base), "level 7 merges again");
    check(!level7_reached(10'd104, base), "level 7 passed by a skip row");
    settle("skip row at level 7");
    delete_all(10'd104, FAMILY_V6, 1);
    report_progress("skip level 7");

    $display("skip: IPv4 chains");
    insert_checked(make_route(10'd105, FAMILY_V4, 32, {96'b0, 32'hc633_6407}), "lone IPv4 /32");
    insert_checked(make_route(10'd105, FAMILY_V4, 32, {96'b0, 32'hc633_6486}), "/32 split at level 5");
    insert_checked(make_route(10'd105, FAMILY_V4, 20, {96'b0, 32'hc633_6000}), "/20 inside");
    insert_checked(make_route(10'd105, FAMILY_V4, 32, {96'b0, 32'h0a00_0001}), "split at level 1");
    insert_checked(make_route(10'd105, FAMILY_V4, 1, {96'b0, 32'h8000_0000}), "root prefix");
    settle("IPv4 chains");
    delete_all(10'd105, FAMILY_V4, 1);
    settle("IPv4 chains deleted");
    report_progress("skip IPv4");
    $display("skip: %0d splits, slowest %0d cycles; %0d merges, slowest %0d cycles", splits,
             split_slowest, merges, merge_slowest);
  endtask

  // Insert and delete at random in sparse deep clusters, with the canonical form checked after
  // every command
  task automatic canonical_churn(input int unsigned commands);
    logic [ADDR_W-1:0] centers[4];
    foreach (centers[index]) begin
      centers[index] = {$urandom, $urandom, $urandom, $urandom};
    end
    $display("churn: %0d commands with the canonical form checked after each", commands);
    for (int unsigned count = 1; count <= commands; count++) begin
      route_t route;
      if (routes.size() != 0 && $urandom_range(9, 0) < 4) begin
        route = routes[$urandom_range(routes.size() - 1, 0)];
        delete_route(route);
      end else begin
        route = make_route(VRF_W'(200 + $urandom_range(2, 0)), family_e'($urandom_range(3, 0) != 0),
                           0, '0);
        if (route.family == FAMILY_V6) begin
          route.length = PREFIX_LEN_W'($urandom_range(MAX_V6_LENGTH, 0));
          route.addr = centers[$urandom_range(3, 0)] ^ ({$urandom, $urandom, $urandom, $urandom}
              >> $urandom_range(127, 6 * $urandom_range(10, 1)));
        end else begin
          route.length = PREFIX_LEN_W'($urandom_range(MAX_V4_LENGTH, 0));
          route.addr = {96'b0, centers[$urandom_range(3, 0)][31:0] ^ ($urandom >> $urandom_range(31, 4))};
        end
        insert(route, 1'b0);
      end
      check_canonical($sformatf("churn %0d", count));
      for (int unsigned probe = 0; probe < 4 && routes.size() != 0; probe++) begin
        route_t target;
        target = routes[$urandom_range(routes.size() - 1, 0)];
        check_lookup(target.vrf, target.family, target.addr ^ ({$urandom, $urandom, $urandom,
                                                                   $urandom} >> $urandom_range(127, 40)));
      end
      if (count % 200 == 0) begin
        check_all(1);
        repeat (150) @(posedge clk);
        check_pools();
        report_progress($sformatf("churn %0d", count));
      end
    end
    for (int unsigned vrf = 200; vrf < 203; vrf++) begin
      delete_all(VRF_W'(vrf), FAMILY_V4, 25);
      delete_all(VRF_W'(vrf), FAMILY_V6, 25);
    end
    check_canonical("churn emptied");
    settle("churn emptied");
    report_progress("churn");
  endtask

  // One-entry result arrays, each in its own level-4 node
  function automatic route_t filler_route(input int unsigned index);
    return make_route(10'd60, FAMILY_V4, 24, {96'b0, 32'h0a01_0000 + (32'(index) << 13)});
  endfunction

  // Insert fillers until the result pool has the given number of free words
  task automatic fill_results(input int unsigned free_target, input int unsigned first);
    int unsigned fillers;
    repeat (200) @(posedge clk);
    fillers = stat.pool_free[POOL_RESULT] - free_target;
    $display("tight: %0d one-entry fillers down to %0d free result words", fillers, free_target);
    for (int unsigned index = 0; index < fillers; index++) begin
      insert(filler_route(first + index), 1'b0);
    end
    repeat (200) @(posedge clk);
    check(stat.pool_free[POOL_RESULT] == POOL_FREE_W'(free_target), $sformatf(
          "tight: %0d free result words after the fillers", stat.pool_free[POOL_RESULT]));
  endtask

  // Insert that the pools may refuse, and that must leave every pool as it was if they do
  task automatic insert_or_refuse(input route_t route, input string what, output status_e status);
    logic complete;
    int unsigned cycles;
    int unsigned published;
    int unsigned free_before[POOLS];
    int unsigned bump_before[POOLS];
    logic [SIZE_CLASSES-1:0] heads_before[POOLS];
    route_t stored;
    repeat (200) @(posedge clk);
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      free_before[pool]  = stat.pool_free[pool];
      bump_before[pool]  = pool_bump(pool);
      heads_before[pool] = pool_heads(pool);
    end
    execute(route_command(OP_ROUTE_INSERT, route), complete, status, cycles, published);
    check(complete && status inside {ST_OK, ST_NO_SPACE}, $sformatf(
          "%s: status %s", what, status.name()));
    check(cycles <= UPDATE_LIMIT, $sformatf("%s: %0d cycles", what, cycles));
    if (status == ST_OK) begin
      stored = route;
      stored.addr = mask_addr(route.family, route.length, route.addr);
      routes.push_back(stored);
    end else begin
      repeat (200) @(posedge clk);
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        check(
            stat.pool_free[pool] == free_before[pool] && pool_bump(pool) == bump_before[pool]
              && pool_heads(pool) == heads_before[pool],
            $sformatf(
            "%s: pool %0d changed by the refusal, %0d free words, %0d before",
            what,
            pool,
            stat.pool_free[pool],
            free_before[pool]
            ));
      end
    end
    $display("%s: %s after %0d cycles", what, status.name(), cycles);
  endtask

  // Wait for the deferred releases, then check that every pool holds its whole reserve
  task automatic check_reserves(input string what);
    repeat (200) @(posedge clk);
    for (int unsigned pool = 1; pool < POOLS; pool++) begin
      check(pool_reserve(pool) == whole_reserve(pool), $sformatf(
            "%s: pool %0d reserve classes %h, whole %h", what, pool, pool_reserve(pool),
            whole_reserve(pool)));
    end
  endtask

  // Two level-9 nodes with two level-10 children each, holding one /66 apiece, so that a delete
  // merges a node whose surviving child is regular and is copied into a one-row block
  function automatic logic [ADDR_W-1:0] merge_addr(input int unsigned node, input int unsigned child);
    return with_chunk(128'h2001_0db8_9a9a_0000 << 64 | (128'(node) << 90), 9, 11 + 40 * child);
  endfunction

  // A merge that draws the level-10 reserve, an insert that takes the space freed beside the
  // refill, and a second merge that needs the same reserve class again
  task automatic merge_reserve_test();
    int unsigned draws;
    $display("tight: two level-9 nodes with two regular level-10 children, level 10 full");
    for (int unsigned node = 0; node < 2; node++) begin
      for (int unsigned child = 0; child < 2; child++) begin
        insert(make_route(VRF_W'(64 + node), FAMILY_V6, 66, merge_addr(node, child)), 1'b0);
        repeat (200) @(posedge clk);
      end
    end
    insert(make_route(10'd66, FAMILY_V6, 66, merge_addr(2, 0)), 1'b0);
    repeat (200) @(posedge clk);
    check(stat.pool_free[10] == '0, $sformatf("tight: %0d level-10 words free, none expected",
                                              stat.pool_free[10]));
    check_canonical("two level-9 nodes");
    check_all(2);
    check_reserves("level 10 filled");

    $display("tight: delete a child, which copies the other into the level-10 reserve");
    draws = reserve_draws[10];
    delete_checked(make_route(10'd64, FAMILY_V6, 66, merge_addr(0, 1)), "first merge");
    check(reserve_draws[10] == draws + 1, "first merge drew the level-10 reserve");
    check_reserves("first merge");
    check_pools();

    $display("tight: an insert takes the word freed beside the refill");
    insert(make_route(10'd67, FAMILY_V6, 66, merge_addr(3, 0)), 1'b0);
    repeat (200) @(posedge clk);
    check(stat.pool_free[10] == '0, $sformatf("tight: %0d level-10 words free before the second merge",
                                              stat.pool_free[10]));

    $display("tight: the second merge draws the same reserve class again");
    draws = reserve_draws[10];
    delete_checked(make_route(10'd65, FAMILY_V6, 66, merge_addr(1, 0)), "second merge");
    check(reserve_draws[10] == draws + 1, "second merge drew the level-10 reserve");
    check_reserves("second merge");
    check_pools();

    $display("tight: every route deleted");
    for (int unsigned vrf = 64; vrf < 68; vrf++) begin
      delete_all(VRF_W'(vrf), FAMILY_V6, 1);
    end
    check(routes.size() == 0, $sformatf("%0d routes left", routes.size()));
    check_reserves("merge routes deleted");
    check_pools();
    report_progress("tight merge reserve");
  endtask

  // Start again from empty pools and an empty root table
  task automatic restart();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    routes.delete();
    sweep_roots();
  endtask

  // A delete that drew the reserve leaves it whole for the next delete, even when an insert
  // wants the space in between
  task automatic reserve_refill_test();
    route_t  shrunk;
    status_e status;
    $display("tight: two 5-entry arrays and a 3-entry array in a full result pool");
    for (int unsigned value = 0; value < 5; value++) begin
      insert(make_route(10'd60, FAMILY_V4, 24, {96'b0, 32'h0a00_0000 | (32'(value) << 8)}), 1'b0);
      insert(make_route(10'd60, FAMILY_V4, 24, {96'b0, 32'h0a00_2000 | (32'(value) << 8)}), 1'b0);
      if (value < 3) begin
        insert(make_route(10'd60, FAMILY_V4, 24, {96'b0, 32'h0a00_4000 | (32'(value) << 8)}), 1'b0);
      end
    end
    fill_results(0, 0);
    check_all(1);

    $display("tight: delete 5 to 4, insert 3 to 4, delete 5 to 4");
    shrunk = make_route(10'd60, FAMILY_V4, 24, {96'b0, 32'h0a00_0400});
    delete_route(shrunk);
    insert_or_refuse(make_route(10'd60, FAMILY_V4, 24, {96'b0, 32'h0a00_4300}), "insert 3 to 4",
                     status);
    delete_route(make_route(10'd60, FAMILY_V4, 24, {96'b0, 32'h0a00_2400}));
    check_all(2);
    repeat (200) @(posedge clk);
    check(u_alloc.u_result_pool.reserve_valid == '1, "result reserve whole after the deletes");
    check_pools();
    report_progress("tight reserve refill");
  endtask

  // A refused insert leaves the only free block whole, and a later insert can take it
  task automatic insert_check_test();
    logic [ADDR_W-1:0] addr;
    status_e status;
    route_t chain_route;
    $display("tight: a chain whose level-8 target takes the last level-8 row");
    addr = 128'h2001_0db8_6363_6300 << 64;
    insert(make_route(10'd63, FAMILY_V6, 50, addr), 1'b0);
    check_canonical("chain to level 8");
    $display("tight: a prefix at the chain's last level, with the level-8 pool full");
    chain_route = make_route(10'd63, FAMILY_V6, 44, addr);
    run_command(OP_ROUTE_INSERT, chain_route, ST_OK, "insert ending at the last level of a chain");
    chain_route.addr = mask_addr(FAMILY_V6, 44, addr);
    routes.push_back(chain_route);
    check_canonical("one-child node above the level-8 target");
    check_all(2);
    $display("tight: a level-7 array grown to 126 results");
    addr = 128'h2001_0db8_4840_0400 << 64;
    for (int unsigned length = 42; length < 48; length++) begin
      for (int unsigned value = 0; value < (1 << (length - 42)); value++) begin
        insert(make_route(10'd61, FAMILY_V6, length, addr | (128'(value) << (128 - length))), 1'b0);
      end
    end
    for (int unsigned value = 0; value < 63; value++) begin
      insert(make_route(10'd61, FAMILY_V6, 48, addr | (128'(value) << 80)), 1'b0);
    end
    fill_results(CLASS_SIZE[SIZE_CLASSES-1], 0);
    check(pool_heads(POOL_RESULT) == SIZE_CLASSES'(1) << (SIZE_CLASSES - 1),
          "tight: the only free result block is of class 127");

    $display("tight: an insert refused at level 8, then the array grown to 127");
    insert_or_refuse(make_route(10'd62, FAMILY_V6, 50, 128'h2001_0db8_5656_5600 << 64),
                     "insert needing a level-8 node", status);
    check(status == ST_NO_SPACE, "insert needing a level-8 node is refused");
    insert(make_route(10'd61, FAMILY_V6, 48, addr | (128'd63 << 80)), 1'b0);
    check(slash48_count(10'd61, addr) == 64, "level-7 array holds 64 /48 routes");
    check_all(1);
    repeat (200) @(posedge clk);
    check_pools();
    report_progress("tight insert check");
  endtask

  // Expect NOT_FOUND for a route that the model does not hold
  task automatic delete_absent(input route_t route, input string what);
    route_t stored;
    stored = route;
    stored.addr = mask_addr(route.family, route.length, route.addr);
    check(find_route(stored) < 0, $sformatf("%s: route is absent from the model", what));
    run_command(OP_ROUTE_DELETE, route, ST_NOT_FOUND, what);
  endtask

  // Directed deletes, down to empty nodes and empty VRFs
  task automatic delete_tests();
    logic [ADDR_W-1:0] addr;
    $display("delete: absent routes");
    delete_absent(make_route(10'd900, FAMILY_V6, 48, 128'h2001_0db8_0001 << 80), "no root");
    delete_absent(make_route(10'd5, FAMILY_V4, 24, {96'b0, 32'h0a0b_0c00}), "walk ends early");
    delete_absent(make_route(10'd5, FAMILY_V4, 24, {96'b0, 32'hc0a8_8237}), "bit clear");
    delete_absent(
        make_route(
        10'd5, FAMILY_V6, 66, 128'h2001_0db8_85a3_1234_fedc_ba98_7654_3210 ^ (128'h2 << 62)),
        "/66 bit clear");
    delete_absent(make_route(10'd5, FAMILY_V6, 64, 128'h2001_0db8_85a3_1235 << 64),
                  "level 10 walk ends early");
    check_all(2);
    report_progress("delete absent");

    $display("delete: last prefix of a node that keeps its children");
    insert(make_route(10'd11, FAMILY_V4, 16, {96'b0, 32'h0a14_0000}), 1'b0);
    insert(make_route(10'd11, FAMILY_V4, 24, {96'b0, 32'h0a14_1e00}), 1'b0);
    insert(make_route(10'd11, FAMILY_V4, 28, {96'b0, 32'h0a14_1e10}), 1'b0);
    delete_route(make_route(10'd11, FAMILY_V4, 16, {96'b0, 32'h0a14_0000}));
    check_all(4);
    delete_route(make_route(10'd11, FAMILY_V4, 28, {96'b0, 32'h0a14_1e10}));
    check_all(4);
    insert(make_route(10'd11, FAMILY_V4, 16, {96'b0, 32'h0a14_0000}), 1'b0);
    delete_route(make_route(10'd11, FAMILY_V4, 24, {96'b0, 32'h0a14_1e00}));
    check_all(4);
    report_progress("delete node prefixes");

    $display("delete: last route of a VRF, then insert again");
    addr = 128'h2001_0db8_00aa_bb00 << 64;
    insert(make_route(10'd12, FAMILY_V6, 48, addr), 1'b0);
    delete_route(make_route(10'd12, FAMILY_V6, 48, addr));
    check_lookup(10'd12, FAMILY_V6, addr);
    check(!read_root({FAMILY_V6, 10'd12}).valid, "VRF 12 root cleared");
    insert(make_route(10'd12, FAMILY_V6, 66, addr), 1'b0);
    delete_route(make_route(10'd11, FAMILY_V4, 16, {96'b0, 32'h0a14_0000}));
    check(!read_root({FAMILY_V4, 10'd11}).valid, "VRF 11 root cleared");
    check_all(4);
    report_progress("delete VRF");

    $display("delete: a 127-entry level-10 array down to empty");
    delete_all(10'd7, FAMILY_V6, 8);
    report_progress("delete level 10");
    $display("delete: a 64-node child array down to empty");
    delete_all(10'd8, FAMILY_V4, 8);
    report_progress("delete children");
    $display("delete: every length on one address");
    delete_all(10'd5, FAMILY_V4, 4);
    delete_all(10'd5, FAMILY_V6, 8);
    check_all(2);
    report_progress("delete lengths");
  endtask

  // Flap one route in a node of seven and watch for words leaking out of the bump region
  task automatic flap_test(input int unsigned flaps);
    route_t extra;
    int unsigned start_free[POOLS];
    int unsigned start_bump;
    $display("flap: insert and delete one route %0d times in a 7-route node", flaps);
    for (int unsigned index = 0; index < 7; index++) begin
      insert(make_route(10'd13, FAMILY_V4, 24, {96'b0, 32'h0a1e_0000 | (32'(index) << 8)}), 1'b0);
    end
    repeat (200) @(posedge clk);
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      start_free[pool] = stat.pool_free[pool];
    end
    start_bump = pool_bump(POOL_RESULT);
    for (int unsigned count = 1; count <= flaps; count++) begin
      extra = make_route(10'd13, FAMILY_V4, 24, {96'b0, 32'h0a1e_0700});
      insert(extra, 1'b0);
      if (count % 100 == 0) begin
        check_lookup(10'd13, FAMILY_V4, {96'b0, 32'h0a1e_0701});
      end
      delete_route(extra);
      if (count % 500 == 0) begin
        check_all(1);
        report_progress($sformatf("flap %0d", count));
      end
    end
    repeat (200) @(posedge clk);
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      check(stat.pool_free[pool] == start_free[pool], $sformatf(
            "flap: pool %0d has %0d free words, %0d before",
            pool,
            stat.pool_free[pool],
            start_free[pool]
            ));
    end
    // One block of each class may come from the bump region while the lists warm up
    check(
        pool_bump(POOL_RESULT) <= start_bump + 15, $sformatf(
        "flap: %0d result words taken from the bump region", pool_bump(POOL_RESULT) - start_bump
        ));
    $display("flap: %0d bump words used, pool 11 at %0d free words",
             pool_bump(POOL_RESULT) - start_bump, stat.pool_free[POOL_RESULT]);
  endtask

  // Full level-0 pool: a VRF's last route is deleted and a new VRF inserted at once
  task automatic root_reuse_test();
    logic [ADDR_W-1:0] addr;
    $display("level 0: fill the roots, delete a VRF's last route, insert a new VRF at once");
    addr = 128'h2001_0db8_0042 << 80;
    for (int unsigned vrf = 20; vrf < 20 + TB_POOL_ROWS[0]; vrf++) begin
      insert(make_route(VRF_W'(vrf), FAMILY_V6, 48, addr), 1'b0);
    end
    run_command(OP_ROUTE_INSERT, make_route(10'd30, FAMILY_V6, 48, addr), ST_NO_SPACE,
                "insert with every root in use");
    delete_route(make_route(10'd20, FAMILY_V6, 48, addr));
    insert(make_route(10'd30, FAMILY_V6, 48, addr), 1'b0);
    check_all(2);
    for (int unsigned vrf = 21; vrf < 20 + TB_POOL_ROWS[0]; vrf++) begin
      delete_route(make_route(VRF_W'(vrf), FAMILY_V6, 48, addr));
    end
    delete_route(make_route(10'd30, FAMILY_V6, 48, addr));
    check_all(2);
    report_progress("level 0");
  endtask

  task automatic sweep_roots();
    @(negedge clk);
    slot.sweep = 1'b1;
    for (int unsigned row = 0; row < ROOT_ROWS; row++) begin
      slot.sweep_row = SWEEP_ROW_W'(row);
      @(negedge clk);
    end
    slot.sweep = 1'b0;
  endtask

  // Reset in the middle of inserts, then check that the engine starts over from empty pools
  task automatic reset_tests();
    for (int unsigned round = 0; round < 8; round++) begin
      route_t route;
      int unsigned delay;
      route = random_route(4);
      delay = $urandom_range(300, 1);
      $display("reset: %0d cycles into an insert", delay);
      send(route_command(OP_ROUTE_INSERT, route));
      repeat (delay) @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        check(stat.pool_free[pool] == POOL_FREE_W'(TB_POOL_ROWS[pool] - model_reserve(pool)),
              $sformatf("pool %0d: %0d words free after reset", pool, stat.pool_free[pool]));
      end
      // Commands wait while the node pools clear the end words of their reserve blocks
      begin
        int unsigned waited = 0;
        while (!route_cmd.ready && waited < 2 * SIZE_CLASSES * SLOT_PERIOD + 16) begin
          @(negedge clk);
          waited++;
        end
      end
      check(route_cmd.ready && !route_cmd.done, "engine idle after reset");
      routes.delete();
      sweep_roots();
      for (int unsigned count = 0; count < 40; count++) begin
        insert(random_route(4), 1'b0);
      end
      check_all(2);
    end
    repeat (200) @(posedge clk);
    check_pools();
    report_progress("reset");
  endtask

  initial begin
    int unsigned commands;
    int unsigned churn_commands;
    passed = 0;
    failed = 0;
    finished = 1'b0;
    route_cmd.valid = 1'b0;
    route_cmd.cmd = '0;
    slot.sweep = 1'b0;
    slot.sweep_row = '0;
    for (int unsigned index = 0; index < 8; index++) begin
      bases[index] = {$urandom, $urandom, $urandom, $urandom};
    end
    wait (start);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    sweep_roots();

    commands = 3000;
    churn_commands = 2000;
    void'($value$plusargs("commands=%d", commands));
    void'($value$plusargs("churn=%d", churn_commands));
    void'($value$plusargs("max_errors=%d", max_errors));
    void'($value$plusargs("max_cycles=%d", max_cycles));

    if (MODE == MODE_TIGHT) begin
      reserve_refill_test();
      restart();
      insert_check_test();
      restart();
      merge_reserve_test();
    end else if (MODE == MODE_FULL) begin
      directed_tests();
      delete_tests();
      slash48_tests();
      skip_tests();
      canonical_churn(churn_commands);
      flap_test(2000);
      $display("random: %0d inserts, replaces and deletes over 4 VRFs", commands);
      for (int unsigned count = 1; count <= commands; count++) begin
        route_t route;
        int unsigned pick;
        route = random_route(4);
        pick  = $urandom_range(9, 0);
        if (pick < 3) begin
          if (routes.size() != 0 && $urandom_range(3, 0) != 0) begin
            route = routes[$urandom_range(routes.size()-1, 0)];
            route.next_hop = NEXT_HOP_W'($urandom);
          end
          if (pick == 0) begin
            replace(route);
          end else begin
            delete_route(route);
          end
        end else begin
          insert(route, 1'b0);
        end
        if (count % 250 == 0) begin
          for (int unsigned probe = 0; probe < 200; probe++) begin
            route_t target;
            target = routes[$urandom_range(routes.size()-1, 0)];
            check_lookup(target.vrf, target.family, target.addr ^ 128'($urandom_range(255, 0)));
          end
          report_progress($sformatf("random %0d", count));
        end
      end
      check_all(2);
      report_progress("random final");
      reset_tests();
    end else begin
      root_reuse_test();
      $display("small pools: inserts until NO_SPACE, tables checked after each");
      for (int unsigned count = 1; count <= 600; count++) begin
        insert(crowded_route(), 1'b1);
        if (count % 20 == 0) begin
          check_all(1);
        end
      end
      check_all(2);
      report_progress("small pools");
      $display("small pools: every route deleted, %0d refused inserts before", refusals);
      delete_all(10'd0, FAMILY_V4, 10);
      delete_all(10'd1, FAMILY_V4, 10);
      check(routes.size() == 0, $sformatf("%0d routes left", routes.size()));
      report_progress("small pools deleted");
      $display("small pools: %0d deletes, %0d blocks from the reserve", deletes, reserve_grants);
    end

    // Let deferred blocks drain so the pool counts settle
    repeat (200) @(posedge clk);
    check_pools();
    $display(
        "allocator: %0d granted, %0d refused, %0d returned, %0d released, %0d tag reads, %0d tag writes",
        grants, refusals, returns, releases, tag_reads, tag_writes);
    $display(
        "%s: %0d passed, %0d failed",
        string'((MODE == MODE_SMALL) ? "small pools" : (MODE == MODE_TIGHT) ? "tight pools" : "full pools"),
        passed, failed);
    finished = 1'b1;
  end

endmodule

module fhd_rupd_tb;

  localparam int unsigned BENCHES = 3;
  localparam string BENCH_NAMES[BENCHES] = '{"full pools", "small pools", "tight pools"};
  localparam string BENCH_KEYS[BENCHES] = '{"full", "small", "tight"};

  logic        [BENCHES-1:0] start = '0;
  logic        [BENCHES-1:0] finished;
  int unsigned               passed       [BENCHES];
  int unsigned               failed       [BENCHES];
  int unsigned               passed_total;
  int unsigned               failed_total;

  for (genvar bench = 0; bench < BENCHES; bench++) begin : g_bench
    fhd_rupd_bench #(
        .MODE(bench)
    ) u_bench (
        .start(start[bench]),
        .finished(finished[bench]),
        .passed(passed[bench]),
        .failed(failed[bench])
    );
  end

  // Run the benches one after another, or only the one that +bench=full, small or tight names
  initial begin
    string only;
    passed_total = 0;
    failed_total = 0;
    only = "";
    void'($value$plusargs("bench=%s", only));
    for (int unsigned bench = 0; bench < BENCHES; bench++) begin
      if (only != "" && only != BENCH_KEYS[bench]) begin
        $display("bench: %s not run, +bench=%s", BENCH_NAMES[bench], only);
        continue;
      end
      $display("bench: %s", BENCH_NAMES[bench]);
      start[bench] = 1'b1;
      wait (finished[bench]);
      passed_total += passed[bench];
      failed_total += failed[bench];
      if (passed[bench] == 0) begin
        $display("FAIL bench %s ran no checks", BENCH_NAMES[bench]);
        failed_total++;
      end
    end
    $display("%0d passed, %0d failed", passed_total, failed_total);
    $finish;
  end

endmodule

// Block allocator unit testbench

module fhd_alloc_tb
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
;

  localparam int unsigned NODE_SPARE = 160;
  localparam int unsigned TB_POOL_ROWS[POOLS] = '{
      24,
      reserve_words(1) + NODE_SPARE,
      reserve_words(2) + NODE_SPARE,
      reserve_words(3) + NODE_SPARE,
      reserve_words(4) + NODE_SPARE,
      reserve_words(5) + NODE_SPARE,
      reserve_words(6) + NODE_SPARE,
      reserve_words(7) + NODE_SPARE,
      reserve_words(8) + NODE_SPARE,
      reserve_words(9) + NODE_SPARE,
      reserve_words(10) + NODE_SPARE,
      reserve_words(POOL_RESULT) + 400
  };
  localparam int unsigned MEMORY_ROWS = 1024;
  localparam int unsigned NODE_LISTS = pool_classes(1);
  localparam int unsigned HANG_CYCLES = 20000;

  // Encodings of the pools' states that the bench looks for
  localparam logic [4:0] NODE_IDLE = 5'd1;
  localparam logic [4:0] NODE_RESPOND = 5'd5;
  localparam logic [4:0] NODE_BELOW = 5'd9;
  localparam logic [4:0] NODE_ABOVE = 5'd11;
  localparam logic [4:0] NODE_UNLINK_PREV_READ = 5'd13;
  localparam logic [2:0] LIST_IDLE = 3'd0;

  typedef struct {
    int unsigned pool;
    int unsigned base;
    int unsigned size_class;
  } block_s;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [PHASE_W-1:0] phase;
  logic [POOLS-1:0] busy_cycle;
  logic [POOLS-1:0] hold = '0;
  longint unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  fhd_alloc_if link ();
  fhd_stat_if stat ();

  always #1 clk = !clk;

  fhd_alloc #(
      .POOL_ROWS(TB_POOL_ROWS)
  ) u_alloc (
      .clk  (clk),
      .rst_n(rst_n),
      .link (link),
      .stat (stat)
  );

  assign stat.stash_used = '0;
  assign link.hold = hold;

  // Bank model: each pool's update cycle comes once in six, and is sometimes taken by the route
  // engine's own accesses. Read data returns after the bank's latency.
  logic [ALLOC_WORD_W-1:0] memory[POOLS][MEMORY_ROWS];

  // Wrap an address past the pool onto its rows, as a memory keeps only its low address bits
  function automatic int unsigned bank_row(input int unsigned pool, input int unsigned address);
    return address % ((pool == 0 || pool == POOL_RESULT) ? MEMORY_ROWS : TB_POOL_ROWS[pool]);
  endfunction
  logic [POOLS-1:0][LAT_RESULT-1:0] read_pending;
  logic [ALLOC_WORD_W-1:0] read_data[POOLS][LAT_RESULT];

  initial begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      for (int unsigned row = 0; row < MEMORY_ROWS; row++) begin
        memory[pool][row] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        // Plant stale free tags, as a memory that held free blocks before a reset would
        if ($urandom_range(3) == 0) begin
          memory[pool][row] = tag_word('{pad: '0, size: TAG_SIZE_W'($urandom_range(1, 40)),
                                          prev_valid: 1'b1, prev: NODE_ADDR_W'($urandom),
                                          next_valid: 1'b1, next: NODE_ADDR_W'($urandom)});
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      busy_cycle[pool] <= ($urandom_range(3) == 0);
    end
    if (!rst_n) begin
      phase <= '0;
      read_pending <= '0;
    end else begin
      phase <= (phase == PHASE_W'(SLOT_PERIOD - 1)) ? '0 : phase + 1'b1;
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        int unsigned latency;
        latency = (pool == POOL_RESULT) ? LAT_RESULT : LAT_NODE;
        read_pending[pool] <= read_pending[pool] >> 1;
        for (int unsigned stage = 0; stage + 1 < LAT_RESULT; stage++) begin
          read_data[pool][stage] <= read_data[pool][stage+1];
        end
        if (link.mem_req[pool] && link.mem_ack[pool]) begin
          if (link.mem_we[pool]) begin
            memory[pool][bank_row(pool, 32'(link.mem_addr[pool]))] <= link.mem_wdata[pool];
          end else begin
            read_pending[pool][latency-1] <= 1'b1;
            read_data[pool][latency-1] <= memory[pool][bank_row(pool, 32'(link.mem_addr[pool]))];
          end
        end
      end
    end
  end

  for (genvar pool = 0; pool < POOLS; pool++) begin : g_bank
    assign link.mem_ack[pool] = link.mem_req[pool] && !busy_cycle[pool]
        && (32'(phase) == pool % SLOT_PERIOD);
    assign link.mem_rvalid[pool] = read_pending[pool][0];
    assign link.mem_rdata[pool] = read_data[pool][0];
  end

  // Look into the node pools for their lists and bump pointers, and count the kinds of release
  // that the churn reaches
  int unsigned node_bump[POOLS];
  logic [NODE_LISTS-1:0] node_head_valid[POOLS];
  int unsigned node_head[POOLS][NODE_LISTS];
  logic [POOLS-1:0] pool_quiet;
  int unsigned merged_below = 0;
  int unsigned merged_above = 0;
  int unsigned merged_both = 0;
  int unsigned lowered_bump = 0;
  int unsigned released_at_zero = 0;
  int unsigned refilled = 0;
  int unsigned split_takes = 0;
  int unsigned unlinked_inner = 0;

  for (genvar pool = 1; pool < LEVELS; pool++) begin : g_peek
    logic below_free;

    always_comb begin
      node_bump[pool] = 32'(u_alloc.g_node_pool[pool].u_pool.bump);
      node_head_valid[pool] = u_alloc.g_node_pool[pool].u_pool.u_lists.head_valid;
      // The list heads sit in the low half of the register file rows
      for (int unsigned list = 0; list < NODE_LISTS; list++) begin
        node_head[pool][list] = 32'(u_alloc.g_node_pool[pool].u_pool.u_lists.u_rows.g_flops.mem[list])
            % (1 << $clog2(TB_POOL_ROWS[pool] + 1));
      end
      pool_quiet[pool] = u_alloc.g_node_pool[pool].u_pool.state
          == NODE_IDLE
          && u_alloc.g_node_pool[pool].u_pool.u_defer.count == '0;
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        if (u_alloc.g_node_pool[pool].u_pool.state == NODE_BELOW
            && u_alloc.g_node_pool[pool].u_pool.access_done) begin
          below_free <= u_alloc.g_node_pool[pool].u_pool.read_is_tag;
          merged_below <= merged_below + 32'(u_alloc.g_node_pool[pool].u_pool.read_is_tag);
        end
        if (u_alloc.g_node_pool[pool].u_pool.defer_pop) begin
          below_free <= 1'b0;
          released_at_zero <= released_at_zero
              + 32'(u_alloc.g_node_pool[pool].u_pool.defer_head.base == '0);
          refilled <= refilled + 32'(u_alloc.g_node_pool[pool].u_pool.defer_head.refill);
        end
        if (u_alloc.g_node_pool[pool].u_pool.state == NODE_ABOVE
            && u_alloc.g_node_pool[pool].u_pool.access_done
            && u_alloc.g_node_pool[pool].u_pool.read_is_tag) begin
          merged_above <= merged_above + 1;
          merged_both <= merged_both + 32'(below_free);
        end
        if (u_alloc.g_node_pool[pool].u_pool.state == NODE_ABOVE
            && u_alloc.g_node_pool[pool].u_pool.end_sum
            == u_alloc.g_node_pool[pool].u_pool.bump) begin
          lowered_bump <= lowered_bump + 1;
        end
        if (u_alloc.g_node_pool[pool].u_pool.state == NODE_RESPOND
            && u_alloc.g_node_pool[pool].u_pool.part_size != '0) begin
          split_takes <= split_takes + 1;
        end
        if (u_alloc.g_node_pool[pool].u_pool.state == NODE_UNLINK_PREV_READ
            && u_alloc.g_node_pool[pool].u_pool.access_done) begin
          unlinked_inner <= unlinked_inner + 1;
        end
      end
    end
  end

  assign pool_quiet[0] = u_alloc.u_root_pool.state == LIST_IDLE
      && u_alloc.u_root_pool.u_defer.count == '0;
  assign pool_quiet[POOL_RESULT] = u_alloc.u_result_pool.state == LIST_IDLE
      && u_alloc.u_result_pool.u_defer.count == '0;

  // Blocks in hand, per pool, and the time of the last publishing write
  block_s held[POOLS][$];
  int unsigned held_words[POOLS];
  longint unsigned last_publish = 0;
  int unsigned grants = 0;
  int unsigned refusals = 0;
  int unsigned reserve_grants = 0;
  int unsigned deferred = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR at cycle %0d: %s", cycle, what);
      if (failed >= 20) begin
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  endfunction

  function automatic int unsigned pool_classes_of(input int unsigned pool);
    return pool_classes(pool);
  endfunction

  function automatic int unsigned bump_limit(input int unsigned pool);
    return TB_POOL_ROWS[pool] - reserve_fit_words(pool, TB_POOL_ROWS[pool]);
  endfunction

  // Pick a class, mostly small, as route arrays are
  function automatic int unsigned random_class(input int unsigned pool);
    int unsigned classes;
    classes = pool_classes_of(pool);
    if (classes == 1) begin
      return 0;
    end
    if ($urandom_range(9) == 0) begin
      return $urandom_range(classes - 1);
    end
    return $urandom_range((classes > 9) ? 8 : classes - 1);
  endfunction

  // One request, held until acknowledged
  task automatic request(input block_op_e op, input int unsigned pool, input int unsigned size_class,
                         input int unsigned base, input bit use_reserve, input bit refill,
                         input int unsigned refill_class, output bit granted,
                         output bit from_reserve, output int unsigned grant_base);
    int unsigned waited;
    link.req <= 1'b1;
    link.op <= op;
    link.pool <= POOL_W'(pool);
    link.size_class <= CLASS_W'(size_class);
    link.base <= BLOCK_ADDR_W'(base);
    link.use_reserve <= use_reserve;
    link.refill <= refill;
    link.refill_class <= CLASS_W'(refill_class);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!link.ack && waited < HANG_CYCLES);
    check(link.ack, $sformatf("%s in pool %0d class %0d not acknowledged", op.name(), pool,
                              size_class));
    granted = link.granted;
    from_reserve = link.from_reserve;
    grant_base = 32'(link.grant_base);
    link.req <= 1'b0;
    @(posedge clk);
  endtask

  // Wait for the room gate before a command starts
  task automatic wait_start();
    int unsigned waited = 0;
    while (!link.start_room && waited < HANG_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(link.start_room, "start room never came");
  endtask

  // Publishing write, at least PUBLISH_FENCE after the last and only with queue room
  task automatic publish();
    int unsigned waited = 0;
    while ((cycle - last_publish < PUBLISH_FENCE || !link.defer_room) && waited < HANG_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(link.defer_room, "deferred-free queue room never came");
    link.publish <= 1'b1;
    @(posedge clk);
    link.publish <= 1'b0;
    last_publish = cycle;
  endtask

  task automatic defer_block(input block_s block, input bit refill, input int unsigned refill_class);
    bit granted;
    bit from_reserve;
    int unsigned grant_base;
    request(BLOCK_DEFER, block.pool, block.size_class, block.base, 1'b0, refill, refill_class,
            granted, from_reserve, grant_base);
    held_words[block.pool] -= CLASS_SIZE[block.size_class];
    deferred++;
  endtask

  // Insert: check every pool, holding each one granted, then take from each
  task automatic insert(input int unsigned pools[$], input bit replace);
    int unsigned classes[$];
    bit granted;
    bit from_reserve;
    int unsigned grant_base;
    bit refused;
    block_s old_blocks[$];
    wait_start();
    refused = 1'b0;
    foreach (pools[index]) begin
      classes.push_back(random_class(pools[index]));
      request(BLOCK_CHECK, pools[index], classes[index], 0, 1'b0, 1'b0, 0, granted, from_reserve,
              grant_base);
      if (!granted) begin
        refused = 1'b1;
        break;
      end
      hold[pools[index]] <= 1'b1;
    end
    if (refused) begin
      hold <= '0;
      refusals++;
      @(posedge clk);
      return;
    end
    foreach (pools[index]) begin
      request(BLOCK_TAKE, pools[index], classes[index], 0, 1'b0, 1'b0, 0, granted, from_reserve,
              grant_base);
      hold[pools[index]] <= 1'b0;
      check(granted && !from_reserve, $sformatf(
            "take in pool %0d class %0d refused after its check", pools[index], classes[index]));
      if (granted) begin
        grants++;
        held[pools[index]].push_back('{pool: pools[index], base: grant_base,
                                        size_class: classes[index]});
        held_words[pools[index]] += CLASS_SIZE[classes[index]];
      end
      // The array this block replaces
      if (replace && held[pools[index]].size() > 1) begin
        int unsigned pick;
        pick = $urandom_range(held[pools[index]].size() - 2);
        old_blocks.push_back(held[pools[index]][pick]);
        held[pools[index]].delete(pick);
      end
    end
    publish();
    foreach (old_blocks[index]) defer_block(old_blocks[index], 1'b0, 0);
  endtask

  // Delete: shrink a held block by one class, drawing on the reserve when nothing else fits
  task automatic shrink(input int unsigned pool, input bit use_reserve);
    block_s old_block;
    int unsigned pick;
    bit granted;
    bit from_reserve;
    int unsigned grant_base;
    bit refill;
    int unsigned new_class;
    if (held[pool].size() == 0) begin
      return;
    end
    wait_start();
    pick = $urandom_range(held[pool].size() - 1);
    old_block = held[pool][pick];
    held[pool].delete(pick);
    refill = 1'b0;
    new_class = 0;
    if (old_block.size_class != 0) begin
      // shrink within the class now and then, as a delete from a large array does
      new_class = ($urandom_range(3) == 0) ? old_block.size_class : old_block.size_class - 1;
      request(BLOCK_TAKE, pool, new_class, 0, use_reserve, 1'b0, 0, granted, from_reserve,
              grant_base);
      check(granted || !use_reserve, $sformatf("delete take in pool %0d class %0d refused", pool,
                                                new_class));
      if (granted) begin
        grants++;
        reserve_grants += 32'(from_reserve);
        refill = from_reserve;
        held[pool].push_back('{pool: pool, base: grant_base, size_class: new_class});
        held_words[pool] += CLASS_SIZE[new_class];
      end
    end
    publish();
    defer_block(old_block, refill, new_class);
  endtask

  // Wait until every release is done
  task automatic settle();
    int unsigned waited = 0;
    repeat (FREE_DELAY + 8) @(posedge clk);
    while (pool_quiet != '1 && waited < HANG_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(pool_quiet == '1, "releases never finished");
    repeat (4) @(posedge clk);
  endtask

  // Walk a node pool's free lists in the bank model and check every tag, link and size, that
  // no free block touches another or the bump pointer, and that the free words add up
  task automatic check_node_pool(input int unsigned pool, input string step);
    int unsigned free_sum;
    int unsigned block_count;
    int unsigned starts[int unsigned];
    logic [TAG_SIZE_W-1:0] sizes[int unsigned];
    free_sum = 0;
    block_count = 0;
    for (int unsigned list = 0; list < NODE_LISTS; list++) begin
      int unsigned addr;
      int unsigned previous;
      bit first;
      if (!node_head_valid[pool][list]) continue;
      addr = node_head[pool][list];
      first = 1'b1;
      previous = 0;
      for (int unsigned steps = 0; steps < MEMORY_ROWS; steps++) begin
        free_tag_t tag;
        free_tag_t last_tag;
        int unsigned size;
        check(is_tag(memory[pool][addr]), $sformatf(
              "%s: pool %0d list %0d block %0d carries no marker", step, pool, list, addr));
        tag = tag_of(memory[pool][addr]);
        size = 32'(tag.size);
        check(size >= CLASS_SIZE[list] && (list + 1 == NODE_LISTS || size < CLASS_SIZE[list+1]),
              $sformatf("%s: pool %0d block %0d of %0d words on list %0d", step, pool, addr, size,
                        list));
        check(first || (tag.prev_valid && 32'(tag.prev) == previous), $sformatf(
              "%s: pool %0d block %0d links back to %0d, not %0d", step, pool, addr, tag.prev,
              previous));
        // A block handed out from the reserve is an ordinary block once released, so free
        // blocks can also lie in the reserve area above the bump region
        check(addr + size <= TB_POOL_ROWS[pool] && (addr + size <= node_bump[pool]
              || addr >= bump_limit(pool)), $sformatf(
              "%s: pool %0d block %0d of %0d words lies across the bump pointer %0d", step, pool,
              addr, size, node_bump[pool]));
        last_tag = tag_of(memory[pool][addr+size-1]);
        check(is_tag(memory[pool][addr+size-1]) && 32'(last_tag.size) == size, $sformatf(
              "%s: pool %0d block %0d has no tail tag of size %0d", step, pool, addr, size));
        check(!starts.exists(addr), $sformatf("%s: pool %0d block %0d listed twice", step, pool,
                                              addr));
        starts[addr] = size;
        free_sum += size;
        block_count++;
        if (!tag.next_valid) break;
        previous = addr;
        addr = 32'(tag.next);
        first = 1'b0;
      end
    end

    // Neighbours of every free block
    foreach (starts[addr]) begin
      check(!starts.exists(addr + starts[addr]), $sformatf(
            "%s: pool %0d free blocks %0d and %0d touch and did not merge", step, pool, addr,
            addr + starts[addr]));
      check(addr + starts[addr] != node_bump[pool], $sformatf(
            "%s: pool %0d free block %0d ends at the bump pointer", step, pool, addr));
    end
    foreach (held[pool][index]) begin
      foreach (starts[addr]) begin
        check(held[pool][index].base + CLASS_SIZE[held[pool][index].size_class] <= addr
              || addr + starts[addr] <= held[pool][index].base, $sformatf(
              "%s: pool %0d free block %0d overlaps the block in hand at %0d", step, pool, addr,
              held[pool][index].base));
      end
    end
    check(free_sum + bump_limit(pool) - node_bump[pool] == 32'(stat.pool_free[pool]), $sformatf(
          "%s: pool %0d lists hold %0d words and the bump region %0d, POOL_FREE %0d", step, pool,
          free_sum, bump_limit(pool) - node_bump[pool], stat.pool_free[pool]));
  endtask

  // Compare every pool's free words with the blocks in hand, after the releases
  task automatic check_pools(input string step, input bit whole_reserve);
    settle();
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      if (whole_reserve) begin
        check(32'(stat.pool_free[pool]) == bump_limit(pool) - held_words[pool], $sformatf(
              "%s: pool %0d POOL_FREE %0d, expected %0d", step, pool, stat.pool_free[pool],
              bump_limit(pool) - held_words[pool]));
      end
      if (pool != 0 && pool != POOL_RESULT) begin
        check_node_pool(pool, step);
      end
    end
  endtask

  // Random commands, as the route engine issues them
  task automatic churn(input int unsigned operations, input bit reserve_draws, input string name);
    for (int unsigned count = 1; count <= operations; count++) begin
      int unsigned kind;
      int unsigned pool;
      // Mostly inserts, so that pools fill, refuse and make deletes draw on the reserve
      kind = $urandom_range(9);
      pool = $urandom_range(POOLS - 1);
      if (kind < 6) begin
        int unsigned pools[$];
        pools.push_back(pool);
        if ($urandom_range(2) == 0) begin
          pools.push_back((pool + 1 + $urandom_range(POOLS - 2)) % POOLS);
        end
        insert(pools, $urandom_range(1) == 0);
      end else begin
        // Deletes must win over inserts once a pool runs short
        shrink(pool, reserve_draws);
        if (held[pool].size() != 0 && $urandom_range(1) == 0) begin
          int unsigned pick;
          wait_start();
          pick = $urandom_range(held[pool].size() - 1);
          publish();
          defer_block(held[pool][pick], 1'b0, 0);
          held[pool].delete(pick);
        end
      end
      if (count % 1000 == 0) begin
        check_pools($sformatf("%s %0d", name, count), 1'b1);
        $display(
            "%s %0d: %0d granted, %0d refused, %0d from reserve, %0d deferred, POOL_FREE[4] %0d, %0d passed, %0d failed",
            name, count, grants, refusals, reserve_grants, deferred, stat.pool_free[4], passed,
            failed);
      end
    end
  endtask

  // Return every block in hand
  task automatic release_all();
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      while (held[pool].size() != 0) begin
        block_s block;
        block = held[pool].pop_front();
        wait_start();
        publish();
        defer_block(block, 1'b0, 0);
      end
    end
  endtask

  task automatic reset_block();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      held[pool].delete();
      held_words[pool] = 0;
    end
    repeat (2) @(posedge clk);
  endtask

  initial begin
    int unsigned operations;
    if (!$value$plusargs("operations=%d", operations)) operations = 20000;
    link.req = 1'b0;
    link.op = BLOCK_TAKE;
    link.pool = '0;
    link.size_class = '0;
    link.base = '0;
    link.use_reserve = 1'b0;
    link.refill = 1'b0;
    link.refill_class = '0;
    link.publish = 1'b0;
    reset_block();

    // Churn with reserve draws and refills, then return everything
    $display("alloc unit: churn with reserve draws, %0d commands", operations / 2);
    churn(operations / 2, 1'b1, "reserve churn");
    release_all();
    check_pools("after returning every block", 1'b1);

    // Without reserve draws no reserve block moves, so returning every block must merge each
    // node pool back into its bump region
    $display("alloc unit: reset in mid-churn, then churn without reserve draws");
    fork
      churn(50, 1'b1, "cut short");
      begin
        repeat (400 + $urandom_range(800)) @(posedge clk);
      end
    join_any
    disable fork;
    link.req <= 1'b0;
    link.publish <= 1'b0;
    hold <= '0;
    reset_block();
    churn(operations / 2, 1'b0, "plain churn");
    release_all();
    check_pools("after the plain churn", 1'b1);
    for (int unsigned pool = 1; pool < LEVELS; pool++) begin
      check(node_bump[pool] == 0 && node_head_valid[pool] == '0, $sformatf(
            "pool %0d did not merge back: bump %0d, lists %b", pool, node_bump[pool],
            node_head_valid[pool]));
    end

    $display(
        "merges: %0d below, %0d above, %0d both, %0d bump lowerings, %0d releases at word 0, %0d refills, %0d split takes, %0d inner unlinks",
        merged_below, merged_above, merged_both, lowered_bump, released_at_zero, refilled,
        split_takes, unlinked_inner);
    check(merged_below != 0 && merged_above != 0 && merged_both != 0 && lowered_bump != 0
          && released_at_zero != 0 && refilled != 0 && split_takes != 0 && unlinked_inner != 0,
          "every kind of release and take was reached");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

// Block allocator unit testbench

module fhd_alloc_tb
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
;

  localparam int unsigned TB_POOL_ROWS[POOLS] = '{
      16,
      600,
      600,
      600,
      600,
      600,
      600,
      600,
      600,
      600,
      600,
      1000
  };
  localparam int unsigned MEMORY_ROWS = 1024;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [PHASE_W-1:0] phase;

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

  // Bank model: each pool is granted one cycle in six, and read data returns after the bank's
  // latency
  link_t memory[POOLS][MEMORY_ROWS];
  logic [LAT_RESULT-1:0] read_pending;
  link_t read_data[LAT_RESULT];
  int unsigned read_latency;

  assign read_latency = (link.mem_pool == POOL_W'(POOL_RESULT)) ? LAT_RESULT : LAT_NODE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
      read_pending <= '0;
    end else begin
      phase <= (phase == PHASE_W'(SLOT_PERIOD - 1)) ? '0 : phase + 1'b1;
      read_pending <= read_pending >> 1;
      for (int unsigned stage = 0; stage + 1 < LAT_RESULT; stage++) begin
        read_data[stage] <= read_data[stage+1];
      end
      if (link.mem_req && link.mem_ack) begin
        if (link.mem_we) begin
          memory[link.mem_pool][link.mem_addr] <= link.mem_wdata;
        end else begin
          read_pending[read_latency-1] <= 1'b1;
          read_data[read_latency-1] <= memory[link.mem_pool][link.mem_addr];
        end
      end
    end
  end

  assign link.mem_ack = link.mem_req && (32'(phase) == 32'(link.mem_pool) % SLOT_PERIOD);
  assign link.mem_rvalid = read_pending[0];
  assign link.mem_rdata = read_data[0];

  // Reference allocator: bump pointers, LIFO lists, split largest piece first, and a reserve
  // block per class carved from the top of each pool
  int unsigned bump[POOLS];
  int unsigned lists[POOLS][SIZE_CLASSES][$];
  bit reserve_whole[POOLS][SIZE_CLASSES];
  int unsigned reserve_base[POOLS][SIZE_CLASSES];
  bit refill_waiting[POOLS][SIZE_CLASSES];
  defer_t deferred[$];
  block_t live[$];
  bit owned[POOLS][MEMORY_ROWS];
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned grants = 0;
  int unsigned splits = 0;
  int unsigned refusals = 0;
  int unsigned released = 0;
  int unsigned reserve_grants = 0;
  int unsigned refills = 0;
  int unsigned waits = 0;

  function automatic int unsigned model_reserve_words(input int unsigned pool);
    int unsigned words = 0;
    for (int unsigned size_class = 0; size_class < SIZE_CLASSES; size_class++) begin
      if (reserve_whole[pool][size_class]) begin
        words += CLASS_SIZE[size_class];
      end
    end
    return words;
  endfunction

  // Return the tail of a block to the lists, largest piece first
  function automatic void model_split(input int unsigned pool, input int unsigned addr,
                                      input int unsigned tail);
    while (tail != 0) begin
      int unsigned piece;
      piece = 0;
      for (int unsigned fit = 0; fit < SIZE_CLASSES; fit++) begin
        if (CLASS_SIZE[fit] <= tail) begin
          piece = fit;
        end
      end
      lists[pool][piece].push_back(addr);
      addr += CLASS_SIZE[piece];
      tail -= CLASS_SIZE[piece];
      splits++;
    end
  endfunction

  // Blocks waiting in the deferred queue that a take would wait for
  function automatic bit model_waits(input int unsigned pool, input int unsigned size_class,
                                     input bit pool_wide);
    foreach (deferred[index]) begin
      if (deferred[index].block.pool == POOL_W'(pool) && (pool_wide
          || (!deferred[index].refill && deferred[index].block.size_class == CLASS_W'(size_class))))
      begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL %s", what);
      end
    end
  endfunction

  function automatic bit model_take(input int unsigned pool, input int unsigned size_class,
                                    input bit use_reserve, output int unsigned base,
                                    output bit from_reserve);
    int unsigned size;
    size = CLASS_SIZE[size_class];
    from_reserve = 1'b0;
    if (lists[pool][size_class].size() != 0) begin
      base = lists[pool][size_class].pop_back();
      return 1'b1;
    end
    check(!model_waits(pool, size_class, 1'b0), $sformatf(
          "take pool %0d class %0d answered while a block of its class waits", pool, size_class));
    if (bump[pool] + size <= TB_POOL_ROWS[pool] - reserve_words(pool)) begin
      base = bump[pool];
      bump[pool] += size;
      return 1'b1;
    end
    for (int unsigned larger = size_class + 1; larger < SIZE_CLASSES; larger++) begin
      if (lists[pool][larger].size() != 0) begin
        int unsigned tail;
        int unsigned addr;
        base = lists[pool][larger].pop_back();
        tail = CLASS_SIZE[larger] - size;
        addr = base + size;
        model_split(pool, addr, tail);
        return 1'b1;
      end
    end
    if (use_reserve && reserve_whole[pool][size_class]) begin
      reserve_whole[pool][size_class] = 1'b0;
      base = reserve_base[pool][size_class];
      from_reserve = 1'b1;
      return 1'b1;
    end
    check(!model_waits(pool, size_class, 1'b1), $sformatf(
          "take pool %0d class %0d refused while blocks of its pool wait", pool, size_class));
    return 1'b0;
  endfunction

  function automatic int unsigned model_free_words(input int unsigned pool);
    int unsigned words;
    words = TB_POOL_ROWS[pool] - reserve_words(pool) - bump[pool];
    for (int unsigned size_class = 0; size_class < SIZE_CLASSES; size_class++) begin
      words += lists[pool][size_class].size() * CLASS_SIZE[size_class];
    end
    return words;
  endfunction

  // Apply releases in the order the allocator makes them
  always @(posedge clk) begin
    if (rst_n && u_alloc.defer_pop) begin
      defer_t entry;
      block_t block;
      entry = deferred.pop_front();
      block = entry.block;
      check(entry == u_alloc.defer_head, "release order");
      if (entry.refill) begin
        reserve_whole[block.pool][entry.refill_class]  = 1'b1;
        reserve_base[block.pool][entry.refill_class]   = block.base;
        refill_waiting[block.pool][entry.refill_class] = 1'b0;
        model_split(block.pool, block.base + CLASS_SIZE[entry.refill_class],
                    CLASS_SIZE[block.size_class] - CLASS_SIZE[entry.refill_class]);
        refills++;
      end else begin
        lists[block.pool][block.size_class].push_back(block.base);
      end
      for (int unsigned word = 0; word < CLASS_SIZE[block.size_class]; word++) begin
        owned[block.pool][block.base+word] = 1'b0;
      end
      released++;
    end
  end

  // Present one block request and hold it until the allocator answers
  task automatic request(input block_op_e op, input defer_t entry, input bit use_reserve,
                         output logic granted, output logic from_reserve,
                         output logic [BLOCK_ADDR_W-1:0] grant_base);
    int unsigned cycles;
    @(negedge clk);
    link.req = 1'b1;
    link.op = op;
    link.pool = entry.block.pool;
    link.size_class = entry.block.size_class;
    link.base = entry.block.base;
    link.use_reserve = use_reserve;
    link.refill = entry.refill;
    link.refill_class = entry.refill_class;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!link.ack);
    if (cycles > 12) begin
      waits++;
    end
    granted = link.granted;
    from_reserve = link.from_reserve;
    grant_base = link.grant_base;
    @(negedge clk);
    link.req = 1'b0;
  endtask

  task automatic give_back(input block_op_e op, input defer_t entry);
    logic granted;
    logic from_reserve;
    logic [BLOCK_ADDR_W-1:0] grant_base;
    request(op, entry, 1'b0, granted, from_reserve, grant_base);
  endtask

  task automatic take(input int unsigned pool, input int unsigned size_class,
                      input bit use_reserve);
    block_t block;
    logic granted;
    logic from_reserve;
    logic [BLOCK_ADDR_W-1:0] grant_base;
    int unsigned expected_base;
    bit expected_grant;
    bit expected_reserve;
    bit overlap;
    block = '{pool: POOL_W'(pool), base: '0, size_class: CLASS_W'(size_class)};
    request(BLOCK_TAKE, '{block: block, refill: 1'b0, refill_class: '0}, use_reserve, granted,
            from_reserve, grant_base);
    expected_grant = model_take(pool, size_class, use_reserve, expected_base, expected_reserve);
    check(
        granted == expected_grant && (!expected_grant || grant_base == expected_base)
          && (!expected_grant || from_reserve == expected_reserve),
        $sformatf(
        "take pool %0d class %0d: granted %0d at %0d reserve %0d, model %0d at %0d reserve %0d",
        pool,
        size_class,
        granted,
        grant_base,
        from_reserve,
        expected_grant,
        expected_base,
        expected_reserve
        ));
    if (granted && from_reserve) begin
      reserve_grants++;
    end
    if (granted) begin
      block.base = grant_base;
      overlap = 1'b0;
      for (int unsigned word = 0; word < CLASS_SIZE[size_class]; word++) begin
        overlap |= owned[pool][block.base+word];
        owned[pool][block.base+word] = 1'b1;
      end
      check(!overlap && 32'(block.base) + CLASS_SIZE[size_class] <= TB_POOL_ROWS[pool], $sformatf(
            "take pool %0d: block %0d overlaps or passes the end", pool, block.base));
      live.push_back(block);
      grants++;
    end else begin
      refusals++;
    end
  endtask

  initial begin
    int unsigned operations;
    link.req = 1'b0;
    link.op = BLOCK_TAKE;
    link.pool = '0;
    link.size_class = '0;
    link.base = '0;
    link.use_reserve = 1'b0;
    link.refill = 1'b0;
    link.refill_class = '0;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      bump[pool] = 0;
      for (int unsigned size_class = 0; size_class < SIZE_CLASSES; size_class++) begin
        reserve_whole[pool][size_class] = size_class < reserve_classes(pool);
        reserve_base[pool][size_class] = TB_POOL_ROWS[pool] - reserve_words(pool) +
            reserve_offset(size_class);
        refill_waiting[pool][size_class] = 1'b0;
      end
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    operations = 20000;
    void'($value$plusargs("operations=%d", operations));
    $display("random: %0d block operations", operations);
    for (int unsigned count = 1; count <= operations; count++) begin
      int unsigned pick;
      pick = $urandom_range(99, 0);
      if (pick < 50 || live.size() == 0) begin
        int unsigned pool;
        int unsigned size_class;
        pool = $urandom_range(POOLS - 1, 0);
        size_class = $urandom_range(pool_classes(pool) - 1, 0);
        if ($urandom_range(1, 0) == 0) begin
          size_class = $urandom_range((pool_classes(pool) > 8) ? 7 : pool_classes(pool) - 1, 0);
        end
        take(pool, size_class, $urandom_range(9, 0) < 3);
      end else begin
        int unsigned index;
        block_t block;
        defer_t entry;
        index = $urandom_range(live.size() - 1, 0);
        block = live[index];
        live.delete(index);
        entry = '{block: block, refill: 1'b0, refill_class: '0};
        if (pick < 70) begin
          give_back(BLOCK_FREE, entry);
          lists[block.pool][block.size_class].push_back(block.base);
          for (int unsigned word = 0; word < CLASS_SIZE[block.size_class]; word++) begin
            owned[block.pool][block.base+word] = 1'b0;
          end
        end else begin
          // Tag the block to refill an empty reserve class it can hold
          for (int unsigned size_class = 0; size_class <= block.size_class; size_class++) begin
            if (size_class < reserve_classes(
                    block.pool
                ) && !entry.refill && !reserve_whole[block.pool][size_class] &&
                    !refill_waiting[block.pool][size_class]) begin
              entry.refill = 1'b1;
              entry.refill_class = CLASS_W'(size_class);
              refill_waiting[block.pool][size_class] = 1'b1;
            end
          end
          deferred.push_back(entry);
          give_back(BLOCK_DEFER, entry);
        end
      end
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        check(stat.pool_free[pool] == POOL_FREE_W'(model_free_words(pool)), $sformatf(
              "pool %0d: %0d free words, model %0d",
              pool,
              stat.pool_free[pool],
              model_free_words(
                  pool
              )
              ));
      end
      if (count % 2000 == 0) begin
        $display(
            "random %0d: %0d granted, %0d refused, %0d from reserve, %0d refills, %0d waits, %0d split pieces, %0d released, %0d passed, %0d failed",
            count, grants, refusals, reserve_grants, refills, waits, splits, released, passed,
            failed);
      end
    end

    // Drain the deferred queue, then return every live block
    repeat (200) @(posedge clk);
    check(deferred.size() == 0, $sformatf("%0d blocks still deferred", deferred.size()));
    while (live.size() != 0) begin
      block_t block;
      block = live.pop_front();
      give_back(BLOCK_FREE, '{block: block, refill: 1'b0, refill_class: '0});
      lists[block.pool][block.size_class].push_back(block.base);
    end
    repeat (20) @(posedge clk);
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      check(stat.pool_free[pool] == POOL_FREE_W'(TB_POOL_ROWS[pool] - model_reserve_words(pool)),
            $sformatf(
            "pool %0d: %0d free and %0d reserve of %0d words at the end",
            pool,
            stat.pool_free[pool],
            model_reserve_words(
                pool
            ),
            TB_POOL_ROWS[pool]
            ));
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

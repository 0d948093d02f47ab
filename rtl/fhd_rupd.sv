// Route update engine

module fhd_rupd
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          fhd_cmd_if.engine  cmd,
          fhd_bank_if.engine root_port,
          fhd_bank_if.engine node_port  [LEVELS],
          fhd_bank_if.engine result_port,
          fhd_alloc_if.rupd  alloc
);

  typedef enum logic [3:0] {
    S_IDLE,
    S_WALK,
    S_DECIDE,
    S_CHECK,
    S_ALLOC,
    S_FRESH,
    S_COPY,
    S_SKIP_READ,
    S_SKIP_WRITE,
    S_PUBLISH,
    S_UNLINK,
    S_DONE
  } state_e;

  state_e                                           state;
  status_e                                          status;

  // Command in hand
  opcode_e                                          opcode;
  family_e                                          family;
  logic       [        VRF_W-1:0]                   vrf;
  logic       [   NEXT_HOP_W-1:0]                   next_hop;
  logic       [   TRIE_KEY_W-1:0]                   key;
  logic       [     LENGTH_W-1:0]                   length;

  // Walk outcome
  logic                                             walk_start;
  logic                                             walk_done;
  logic                                             walk_req;
  logic       [       BANK_W-1:0]                   walk_bank;
  logic       [ BLOCK_ADDR_W-1:0]                   walk_addr;
  logic       [      LEVEL_W-1:0]                   prefix_level;
  logic                                             long_prefix;
  logic                                             slash48;
  logic       [  INT_INDEX_W-1:0]                   int_index;
  logic                                             root_found;
  logic       [      LEVEL_W-1:0]                   level;
  logic       [  NODE_ADDR_W-1:0]                   node_addr;
  logic       [ CHILD_BASE_W-1:0]                   child_base;
  logic       [RESULT_BASE_W-1:0]                   result_base;
  logic       [      COUNT_W-1:0]                   ext_total;
  logic       [      COUNT_W-1:0]                   ext_below;
  logic                                             skip_stop;
  logic                                             bad_row;
  logic       [      LEVEL_W-1:0]                   split_level;
  skip_t                                            skip_fields;
  logic                                             above_valid;
  logic       [      LEVEL_W-1:0]                   above_level;
  logic       [  NODE_ADDR_W-1:0]                   above_addr;
  skip_t                                            above_fields;
  logic                                             survivor_valid;
  logic       [      LEVEL_W-1:0]                   survivor_level;
  logic       [  NODE_ADDR_W-1:0]                   survivor_addr;
  logic       [ CHILD_BASE_W-1:0]                   survivor_child_base;
  logic       [      COUNT_W-1:0]                   survivor_total;
  logic       [      COUNT_W-1:0]                   survivor_rank;
  logic                                             survivor_bare;
  logic                                             survivor_above_valid;
  logic       [      LEVEL_W-1:0]                   survivor_above_level;
  logic       [  NODE_ADDR_W-1:0]                   survivor_above_addr;
  skip_t                                            survivor_above_fields;

  // Decision inputs
  logic                                             reached;
  logic                                             present;
  logic       [      COUNT_W-1:0]                   results_total;
  logic       [      COUNT_W-1:0]                   result_rank;
  logic                                             node_empties;
  node7_t                                           node_set;
  node7_t                                           node_cleared;
  node7_t                                           survivor_cleared;
  logic       [        POOLS-1:0]                   empty_unlink_mask;
  logic       [        POOLS-1:0][BLOCK_ADDR_W-1:0] empty_unlink_base;
  logic       [        POOLS-1:0][     CLASS_W-1:0] empty_unlink_class;

  // Blocks
  logic                                             branch;
  logic       [      LEVEL_W-1:0]                   first_level;
  logic       [      LEVEL_W-1:0]                   chain_level;
  logic       [   SKIP_KEY_W-1:0]                   chain_key;
  logic       [        POOLS-1:0]                   need_mask;
  logic       [        POOLS-1:0]                   checked_mask;
  logic       [        POOLS-1:0]                   taken_mask;
  logic       [        POOLS-1:0][BLOCK_ADDR_W-1:0] block_base;
  logic                                             reserve_used;
  logic       [        POOLS-1:0]                   unlink_mask;
  logic       [        POOLS-1:0][BLOCK_ADDR_W-1:0] unlink_base;
  logic       [        POOLS-1:0][     CLASS_W-1:0] unlink_class;
  logic       [       POOL_W-1:0]                   unlink_pool;

  // Copy
  logic                                             copy_start;
  logic                                             copy_done;
  logic                                             copy_remove;
  logic       [       POOL_W-1:0]                   copy_pool;
  logic       [      CLASS_W-1:0]                   copy_class;
  logic       [ BLOCK_ADDR_W-1:0]                   copy_src;
  logic       [ BLOCK_ADDR_W-1:0]                   copy_dst;
  logic       [      COUNT_W-1:0]                   copy_count;
  logic       [      COUNT_W-1:0]                   copy_rank;
  logic       [        POOLS-1:0]                   fresh_pending;
  logic       [       WORD_W-1:0]                   fresh_word            [POOLS];

  // Skip row split and merge
  skip_mode_e                                       skip_mode;
  logic                                             skip_read_done;
  logic                                             skip_write_done;
  logic       [        POOLS-1:0]                   skip_need_mask;
  logic       [       POOL_W-1:0]                   skip_wide_pool;
  logic       [      CLASS_W-1:0]                   skip_wide_class;
  logic       [        POOLS-1:0]                   skip_unlink_mask;
  logic       [        POOLS-1:0][BLOCK_ADDR_W-1:0] skip_unlink_base;
  logic       [        POOLS-1:0][     CLASS_W-1:0] skip_unlink_class;
  logic       [      LEVEL_W-1:0]                   skip_publish_level;
  logic       [  NODE_ADDR_W-1:0]                   skip_publish_addr;
  node7_t                                           skip_publish_word;
  logic                                             skip_bad_row;

  // Publishing write
  logic                                             publish_root;
  logic                                             publish_valid;
  logic                                             publish_child;
  logic                                             publish_result;
  logic       [      LEVEL_W-1:0]                   publish_level;
  logic       [  NODE_ADDR_W-1:0]                   publish_addr;
  node7_t                                           publish_node;
  node7_t                                           publish_word;
  logic                                             write_valid;
  logic       [       BANK_W-1:0]                   write_bank;
  logic       [ BLOCK_ADDR_W-1:0]                   write_addr;
  logic       [       WORD_W-1:0]                   write_wdata;

  // Single bank access in flight
  logic                                             acc_req;
  logic                                             acc_we;
  logic       [       BANK_W-1:0]                   acc_bank;
  logic       [ BLOCK_ADDR_W-1:0]                   acc_addr;
  logic       [       WORD_W-1:0]                   acc_wdata;
  logic                                             acc_ack;
  logic                                             acc_rvalid;
  logic       [       WORD_W-1:0]                   acc_rdata;

  // Per-bank requests of this engine
  logic       [        BANKS-1:0]                   own_req;
  logic       [        BANKS-1:0]                   own_we;
  logic       [ BLOCK_ADDR_W-1:0]                   own_addr              [BANKS];
  logic       [       WORD_W-1:0]                   own_wdata             [BANKS];
  logic       [        BANKS-1:0]                   own_ack;
  logic       [        BANKS-1:0]                   own_rvalid;
  logic       [       WORD_W-1:0]                   bank_rdata            [BANKS];

  logic       [        POOLS-1:0]                   alloc_pending;
  logic       [       POOL_W-1:0]                   alloc_pool;

  fhd_rupd_access_if copy_access ();
  fhd_rupd_access_if skip_access ();

  // Capture a command. None starts while a pool has more than DUE_LIMIT releases due and not
  // done, because a take could wait behind all of them.
  assign cmd.ready = (state == S_IDLE) && alloc.start_room;
  assign walk_start = cmd.valid && cmd.ready && cmd.cmd.opcode inside {
      OP_ROUTE_INSERT, OP_ROUTE_REPLACE, OP_ROUTE_DELETE};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opcode <= OP_NOP;
    end else if (cmd.valid && cmd.ready) begin
      opcode <= cmd.cmd.opcode;
      family <= cmd.cmd.family;
      vrf <= cmd.cmd.vrf;
      next_hop <= cmd.cmd.next_hop;
      if (cmd.cmd.family == FAMILY_V6) begin
        key <= cmd.cmd.addr[ADDR_W-1-:TRIE_KEY_W];
        length <= LENGTH_W'(cmd.cmd.length);
      end else begin
        key <= {
          V4_KEY_OFFSET'(0),
          cmd.cmd.addr[V4_ADDR_W-1:0],
          (TRIE_KEY_W - V4_KEY_OFFSET - V4_ADDR_W)'(0)
        };
        length <= LENGTH_W'(cmd.cmd.length) + LENGTH_W'(V4_KEY_OFFSET);
      end
    end
  end

  fhd_rupd_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .start(walk_start),
      .family(family),
      .vrf(vrf),
      .key(key),
      .length(length),
      .done(walk_done),
      .acc_req(walk_req),
      .acc_bank(walk_bank),
      .acc_addr(walk_addr),
      .acc_ack(acc_ack),
      .acc_rvalid(acc_rvalid),
      .acc_rdata(acc_rdata),
      .prefix_level(prefix_level),
      .long_prefix(long_prefix),
      .slash48(slash48),
      .int_index(int_index),
      .root_found(root_found),
      .level(level),
      .node_addr(node_addr),
      .child_base(child_base),
      .result_base(result_base),
      .ext_total(ext_total),
      .ext_below(ext_below),
      .skip_stop(skip_stop),
      .bad_row(bad_row),
      .split_level(split_level),
      .skip_fields(skip_fields),
      .above_valid(above_valid),
      .above_level(above_level),
      .above_addr(above_addr),
      .above_fields(above_fields),
      .survivor_valid(survivor_valid),
      .survivor_level(survivor_level),
      .survivor_addr(survivor_addr),
      .survivor_child_base(survivor_child_base),
      .survivor_total(survivor_total),
      .survivor_rank(survivor_rank),
      .survivor_bare(survivor_bare),
      .survivor_above_valid(survivor_above_valid),
      .survivor_above_level(survivor_above_level),
      .survivor_above_addr(survivor_above_addr),
      .survivor_above_fields(survivor_above_fields),
      .reached(reached),
      .present(present),
      .results_total(results_total),
      .result_rank(result_rank),
      .node_empties(node_empties),
      .node_set(node_set),
      .node_cleared(node_cleared),
      .survivor_cleared(survivor_cleared),
      .empty_unlink_mask(empty_unlink_mask),
      .empty_unlink_base(empty_unlink_base),
      .empty_unlink_class(empty_unlink_class)
  );

  // Build a fresh path: the row at the first level, then one skip row for the levels that hold
  // nothing, then the node with the prefix. A root is never a skip row, so a path from the root
  // starts its chain at level 1.
  assign chain_level = (first_level == '0) ? LEVEL_W'(1) : first_level;
  assign chain_key   = key_window(key, chain_level);

  for (genvar node_level = 0; node_level < LEVELS; node_level++) begin : g_fresh
    localparam logic [LEVEL_W-1:0] NODE_LEVEL = LEVEL_W'(unsigned'(node_level));

    node7_t word;

    always_comb begin
      word = '0;
      if (NODE_LEVEL == prefix_level) begin
        if (long_prefix) begin
          word.node.ext_bitmap = EXT_BITMAP_W'(1'b1) << chunk_of(key, NODE_LEVEL);
        end else if (slash48) begin
          word.slash48_bitmap = SLASH48_BITMAP_W'(1'b1) << chunk_of(key, NODE_LEVEL);
        end else begin
          word.node.int_bitmap = INT_BITMAP_W'(1'b1) << int_index;
        end
        word.node.result_base = block_base[POOL_RESULT];
      end else if (NODE_LEVEL == chain_level) begin
        word = skip_row(prefix_level - chain_level, chain_key,
                        CHILD_BASE_W'(block_base[prefix_level]));
      end else if (node_level == 0) begin
        word.node.ext_bitmap = EXT_BITMAP_W'(1'b1) << chunk_of(key, NODE_LEVEL);
        word.node.child_base = CHILD_BASE_W'(block_base[1]);
      end
    end

    assign fresh_word[node_level] = WORD_W'(word);
  end

  assign fresh_word[POOL_RESULT] = WORD_W'(next_hop);

  // Pick the next pool to check or allocate from, and the next block to unlink
  always_comb begin
    alloc_pending = need_mask & ~((state == S_CHECK) ? checked_mask : taken_mask);
    alloc_pool = '0;
    unlink_pool = '0;
    for (int unsigned pool = POOLS; pool > 0; pool--) begin
      if (alloc_pending[pool-1]) begin
        alloc_pool = POOL_W'(pool - 1);
      end
      if (unlink_mask[pool-1]) begin
        unlink_pool = POOL_W'(pool - 1);
      end
    end
  end

  // Block requests
  always_comb begin
    alloc.req = 1'b0;
    alloc.op = BLOCK_TAKE;
    alloc.pool = alloc_pool;
    alloc.size_class = (alloc_pool == copy_pool) ? copy_class : '0;
    alloc.base = '0;
    alloc.use_reserve = (opcode == OP_ROUTE_DELETE);
    alloc.refill = 1'b0;
    alloc.refill_class = copy_class;
    alloc.publish = cmd.publish;
    alloc.hold = '0;
    if (state == S_CHECK || state == S_ALLOC) begin
      alloc.hold = checked_mask & ~taken_mask;
    end
    if (state == S_CHECK) begin
      alloc.req = |alloc_pending;
      alloc.op  = BLOCK_CHECK;
    end else if (state == S_ALLOC) begin
      alloc.req = |alloc_pending;
    end else if (state == S_UNLINK) begin
      alloc.req = |unlink_mask;
      alloc.op = BLOCK_DEFER;
      alloc.pool = unlink_pool;
      alloc.size_class = unlink_class[unlink_pool];
      alloc.base = unlink_base[unlink_pool];
      alloc.refill = reserve_used && (unlink_pool == copy_pool);
    end
  end

  // Copy the changed array into its fresh block
  assign copy_dst   = block_base[copy_pool];
  assign copy_start = (state == S_FRESH) && (fresh_pending == '0);

  fhd_rupd_copy u_copy (
      .clk(clk),
      .rst_n(rst_n),
      .start(copy_start),
      .remove(copy_remove),
      .bank(BANK_W'(copy_pool)),
      .src(copy_src),
      .dst(copy_dst),
      .count(copy_count),
      .rank(copy_rank),
      .fresh(fresh_word[copy_pool]),
      .done(copy_done),
      .access(copy_access)
  );

  fhd_rupd_skip u_skip (
      .clk(clk),
      .rst_n(rst_n),
      .mode(skip_mode),
      .read_go(state == S_SKIP_READ),
      .write_go(state == S_SKIP_WRITE),
      .cancel(state == S_DONE),
      .read_done(skip_read_done),
      .write_done(skip_write_done),
      .key(key),
      .next_hop(next_hop),
      .prefix_level(prefix_level),
      .long_prefix(long_prefix),
      .slash48(slash48),
      .int_index(int_index),
      .level(level),
      .node_addr(node_addr),
      .skip_fields(skip_fields),
      .split_level(split_level),
      .node_cleared(node_cleared),
      .above_valid(above_valid),
      .above_level(above_level),
      .above_addr(above_addr),
      .above_fields(above_fields),
      .survivor_level(survivor_level),
      .survivor_addr(survivor_addr),
      .survivor_rank(survivor_rank),
      .survivor_cleared(survivor_cleared),
      .survivor_above_valid(survivor_above_valid),
      .survivor_above_level(survivor_above_level),
      .survivor_above_addr(survivor_above_addr),
      .survivor_above_fields(survivor_above_fields),
      .empty_unlink_mask(empty_unlink_mask),
      .empty_unlink_base(empty_unlink_base),
      .empty_unlink_class(empty_unlink_class),
      .block_base(block_base),
      .need_mask(skip_need_mask),
      .wide_pool(skip_wide_pool),
      .wide_class(skip_wide_class),
      .unlink_mask(skip_unlink_mask),
      .unlink_base(skip_unlink_base),
      .unlink_class(skip_unlink_class),
      .publish_level(skip_publish_level),
      .publish_addr(skip_publish_addr),
      .publish_word(skip_publish_word),
      .bad_row(skip_bad_row),
      .access(skip_access)
  );

  // Publishing word with the fresh block linked in
  always_comb begin
    publish_word = publish_node;
    if (publish_child) begin
      publish_word.node.child_base = CHILD_BASE_W'(copy_dst);
    end
    if (publish_result) begin
      publish_word.node.result_base = copy_dst;
    end
  end

  // Share one access between walk, copy and publishing write
  always_comb begin
    acc_req   = write_valid;
    acc_we    = 1'b1;
    acc_bank  = write_bank;
    acc_addr  = write_addr;
    acc_wdata = write_wdata;
    if (state == S_WALK) begin
      acc_req   = walk_req;
      acc_we    = 1'b0;
      acc_bank  = walk_bank;
      acc_addr  = walk_addr;
      acc_wdata = '0;
    end else if (state == S_COPY) begin
      acc_req   = copy_access.req;
      acc_we    = copy_access.we;
      acc_bank  = copy_access.bank;
      acc_addr  = copy_access.addr;
      acc_wdata = copy_access.wdata;
    end else if (state == S_SKIP_READ || state == S_SKIP_WRITE) begin
      acc_req   = skip_access.req;
      acc_we    = skip_access.we;
      acc_bank  = skip_access.bank;
      acc_addr  = skip_access.addr;
      acc_wdata = skip_access.wdata;
    end
  end

  assign copy_access.ack    = acc_ack;
  assign copy_access.rvalid = acc_rvalid;
  assign copy_access.rdata  = acc_rdata;
  assign skip_access.ack    = acc_ack;
  assign skip_access.rvalid = acc_rvalid;
  assign skip_access.rdata  = acc_rdata;

  // Route the engine's accesses to the banks
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      own_req[bank] = acc_req && (acc_bank == BANK_W'(bank));
      own_we[bank] = acc_we;
      own_addr[bank] = acc_addr;
      own_wdata[bank] = acc_wdata;
    end
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      if (fresh_pending[pool]) begin
        own_req[pool] = 1'b1;
        own_we[pool] = 1'b1;
        own_addr[pool] = block_base[pool];
        own_wdata[pool] = fresh_word[pool];
      end
    end
    acc_ack = own_ack[acc_bank];
    acc_rvalid = own_rvalid[acc_bank];
    acc_rdata = bank_rdata[acc_bank];
  end

  fhd_rupd_ports u_ports (
      .clk(clk),
      .rst_n(rst_n),
      .own_req(own_req),
      .own_we(own_we),
      .own_addr(own_addr),
      .own_wdata(own_wdata),
      .own_ack(own_ack),
      .own_rvalid(own_rvalid),
      .bank_rdata(bank_rdata),
      .link_req(alloc.mem_req),
      .link_we(alloc.mem_we),
      .link_addr(alloc.mem_addr),
      .link_wdata(alloc.mem_wdata),
      .link_ack(alloc.mem_ack),
      .link_rvalid(alloc.mem_rvalid),
      .link_rdata(alloc.mem_rdata),
      .root_port(root_port),
      .node_port(node_port),
      .result_port(result_port)
  );

  // Outcome
  assign cmd.publish = (state == S_PUBLISH) && acc_ack;
  assign cmd.done = (state == S_DONE);
  assign cmd.status = status;
  assign cmd.detail = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      status <= ST_OK;
      write_valid <= 1'b0;
      write_bank <= '0;
      need_mask <= '0;
      checked_mask <= '0;
      taken_mask <= '0;
      unlink_mask <= '0;
      fresh_pending <= '0;
      reserve_used <= 1'b0;
      branch <= 1'b0;
      first_level <= '0;
      copy_remove <= 1'b0;
      copy_pool <= '0;
      copy_class <= '0;
      copy_count <= '0;
      copy_rank <= '0;
      publish_root <= 1'b0;
      publish_valid <= 1'b0;
      publish_child <= 1'b0;
      publish_result <= 1'b0;
      publish_level <= '0;
      skip_mode <= SKIP_NONE;
    end else begin
      if (write_valid && acc_ack) begin
        write_valid <= 1'b0;
      end
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        if (fresh_pending[pool] && own_ack[pool]) begin
          fresh_pending[pool] <= 1'b0;
        end
      end

      case (state)
        S_IDLE: begin
          if (cmd.valid && cmd.ready) begin
            need_mask <= '0;
            checked_mask <= '0;
            taken_mask <= '0;
            unlink_mask <= '0;
            reserve_used <= 1'b0;
            branch <= 1'b0;
            copy_remove <= 1'b0;
            copy_count <= '0;
            publish_root <= 1'b0;
            publish_child <= 1'b0;
            publish_result <= 1'b0;
            skip_mode <= SKIP_NONE;
            if (walk_start) begin
              state <= S_WALK;
            end else begin
              status <= ST_NOT_FOUND;
              state  <= S_DONE;
            end
          end
        end

        S_WALK: begin
          if (walk_done) begin
            state <= S_DECIDE;
          end
        end

        // Inserts check every pool before they take anything
        S_DECIDE: begin
          state <= (opcode == OP_ROUTE_INSERT) ? S_CHECK : S_ALLOC;
          publish_level <= level;
          publish_addr <= node_addr;
          if (bad_row) begin
            // The walk met a skip row it must not follow, so the command changes nothing
            status <= ST_BAD_ROW;
            state  <= S_DONE;
          end else if (!root_found) begin
            if (opcode == OP_ROUTE_INSERT) begin
              // Start a new VRF from a fresh root
              branch <= 1'b1;
              first_level <= '0;
              for (int unsigned pool = 0; pool < POOLS; pool++) begin
                need_mask[pool] <= (pool == POOL_RESULT) || (pool == 0)
                    || (LEVEL_W'(pool) == prefix_level)
                    || ((pool == 1) && (prefix_level != '0));
              end
              copy_pool <= '0;
              copy_class <= '0;
              copy_src <= '0;
              copy_count <= COUNT_W'(1'b1);
              copy_rank <= '0;
              publish_root <= 1'b1;
              publish_valid <= 1'b1;
            end else begin
              status <= ST_NOT_FOUND;
              state  <= S_DONE;
            end
          end else if (skip_stop) begin
            // Split the skip row where the key leaves it or the prefix ends inside it
            if (opcode == OP_ROUTE_INSERT) begin
              skip_mode <= SKIP_SPLIT;
              state <= S_SKIP_READ;
            end else begin
              status <= ST_NOT_FOUND;
              state  <= S_DONE;
            end
          end else if (!reached) begin
            if (opcode == OP_ROUTE_INSERT) begin
              // Hang a fresh path below this node, copying its child array
              branch <= 1'b1;
              first_level <= level + 1'b1;
              for (int unsigned pool = 0; pool < POOLS; pool++) begin
                need_mask[pool] <= (pool == POOL_RESULT) || (LEVEL_W'(pool) == level + 1'b1)
                    || (LEVEL_W'(pool) == prefix_level);
              end
              copy_pool <= level + 1'b1;
              copy_src <= BLOCK_ADDR_W'(child_base);
              copy_count <= ext_total + 1'b1;
              copy_class <= class_of(ext_total + 1'b1);
              copy_rank <= ext_below;
              unlink_mask[level+1'b1] <= ext_total != '0;
              unlink_base[level+1'b1] <= BLOCK_ADDR_W'(child_base);
              unlink_class[level+1'b1] <= class_of(ext_total);
              publish_node <= node_set;
              publish_child <= 1'b1;
            end else begin
              status <= ST_NOT_FOUND;
              state  <= S_DONE;
            end
          end else if (opcode == OP_ROUTE_REPLACE) begin
            // Overwrite the result word in place
            if (present) begin
              write_bank <= BANK_W'(POOL_RESULT);
              write_addr <= result_base + BLOCK_ADDR_W'(result_rank);
              write_wdata <= WORD_W'(next_hop);
              state <= S_PUBLISH;
            end else begin
              status <= ST_NOT_FOUND;
              state  <= S_DONE;
            end
          end else if (opcode == OP_ROUTE_INSERT) begin
            // Copy the result array with the new result at its rank
            if (!present) begin
              copy_pool <= POOL_W'(POOL_RESULT);
              copy_src <= result_base;
              copy_count <= results_total + 1'b1;
              copy_class <= class_of(results_total + 1'b1);
              copy_rank <= result_rank;
              need_mask <= POOLS'(1'b1) << POOL_RESULT;
              unlink_mask[POOL_RESULT] <= results_total != '0;
              unlink_base[POOL_RESULT] <= result_base;
              unlink_class[POOL_RESULT] <= class_of(results_total);
              publish_node <= node_set;
              publish_result <= 1'b1;
            end else begin
              status <= ST_EXISTS;
              state  <= S_DONE;
            end
          end else if (!present) begin
            status <= ST_NOT_FOUND;
            state  <= S_DONE;
          end else if (!node_empties && results_total == COUNT_W'(1'b1)
              && ext_total == COUNT_W'(1'b1) && level != '0 && level != LEVEL_W'(LEVELS - 1)) begin
            // The node keeps one child and no prefix, so its chain becomes one skip row
            skip_mode <= SKIP_MERGE_NODE;
            state <= S_SKIP_READ;
          end else if (!node_empties) begin
            // Copy the result array without the entry, or drop it if it was the last
            copy_remove <= 1'b1;
            copy_pool <= POOL_W'(POOL_RESULT);
            copy_src <= result_base;
            copy_count <= results_total - 1'b1;
            copy_class <= class_of(results_total - 1'b1);
            copy_rank <= result_rank;
            need_mask <= POOLS'(results_total != COUNT_W'(1'b1)) << POOL_RESULT;
            unlink_mask[POOL_RESULT] <= 1'b1;
            unlink_base[POOL_RESULT] <= result_base;
            unlink_class[POOL_RESULT] <= class_of(results_total);
            publish_node <= node_cleared;
            publish_result <= results_total != COUNT_W'(1'b1);
          end else if (survivor_valid && survivor_bare && survivor_total == COUNT_W'(2)
              && survivor_level != '0) begin
            // The surviving ancestor keeps one child and no prefix, so it merges. Its child
            // array is not shrunk first, because the merged skip row would leave the copy unlinked.
            skip_mode <= SKIP_MERGE_SURVIVOR;
            state <= S_SKIP_READ;
          end else if (survivor_valid) begin
            // Copy the surviving ancestor's child array without the emptied branch
            copy_remove <= 1'b1;
            copy_pool <= POOL_W'(survivor_level + 1'b1);
            copy_src <= BLOCK_ADDR_W'(survivor_child_base);
            copy_count <= survivor_total - 1'b1;
            copy_class <= class_of(survivor_total - 1'b1);
            copy_rank <= survivor_rank;
            for (int unsigned pool = 0; pool < POOLS; pool++) begin
              need_mask[pool] <= (LEVEL_W'(pool) == survivor_level + 1'b1)
                  && (survivor_total != COUNT_W'(1'b1)) && (pool != POOL_RESULT);
            end
            unlink_mask   <= empty_unlink_mask;
            unlink_base   <= empty_unlink_base;
            unlink_class  <= empty_unlink_class;
            publish_level <= survivor_level;
            publish_addr  <= survivor_addr;
            publish_node  <= survivor_cleared;
            publish_child <= survivor_total != COUNT_W'(1'b1);
          end else begin
            // The VRF and family empties
            unlink_mask   <= empty_unlink_mask;
            unlink_base   <= empty_unlink_base;
            unlink_class  <= empty_unlink_class;
            publish_root  <= 1'b1;
            publish_valid <= 1'b0;
          end
        end

        // Refuse an insert that some pool cannot serve, before any pool changes
        S_CHECK: begin
          if (alloc.req && alloc.ack) begin
            if (alloc.granted) begin
              checked_mask[alloc_pool] <= 1'b1;
            end else begin
              status <= ST_NO_SPACE;
              state  <= S_DONE;
            end
          end else if (alloc_pending == '0) begin
            state <= S_ALLOC;
          end
        end

        // Take every block before anything is written. Checked pools and deletes, which may draw
        // on the reserve, are always granted.
        S_ALLOC: begin
          if (alloc.req && alloc.ack) begin
            taken_mask[alloc_pool] <= 1'b1;
            block_base[alloc_pool] <= alloc.grant_base;
            reserve_used <= reserve_used || alloc.from_reserve;
          end else if (alloc_pending == '0) begin
            fresh_pending <= branch ? need_mask & ~(POOLS'(1'b1) << first_level) : '0;
            state <= (skip_mode != SKIP_NONE) ? S_SKIP_WRITE : S_FRESH;
          end
        end

        // Take the blocks that the skip row work found it needs
        S_SKIP_READ: begin
          if (skip_read_done && skip_bad_row) begin
            status <= ST_BAD_ROW;
            state  <= S_DONE;
          end else if (skip_read_done) begin
            need_mask <= skip_need_mask;
            copy_pool <= skip_wide_pool;
            copy_class <= skip_wide_class;
            unlink_mask <= skip_unlink_mask;
            unlink_base <= skip_unlink_base;
            unlink_class <= skip_unlink_class;
            state <= (opcode == OP_ROUTE_INSERT) ? S_CHECK : S_ALLOC;
          end
        end

        S_SKIP_WRITE: begin
          if (skip_write_done) begin
            write_wdata <= WORD_W'(skip_publish_word);
            write_bank <= BANK_W'(skip_publish_level);
            write_addr <= BLOCK_ADDR_W'(skip_publish_addr);
            state <= S_PUBLISH;
          end
        end

        S_FRESH: begin
          if (copy_start) begin
            state <= S_COPY;
          end
        end

        S_COPY: begin
          if (copy_done) begin
            write_wdata <= WORD_W'(publish_word);
            write_bank  <= BANK_W'(publish_level);
            write_addr  <= BLOCK_ADDR_W'(publish_addr);
            if (publish_root) begin
              write_bank <= BANK_W'(BANK_ROOT);
              write_addr <= BLOCK_ADDR_W'({family, vrf});
              write_wdata <= WORD_W'(root_t
'{valid: publish_valid, ptr: publish_valid ? ROOT_PTR_W'(block_base[0]) : '0}
              );
            end
            state <= S_PUBLISH;
          end
        end

        // Raise the publishing write only while the fence is open
        S_PUBLISH: begin
          if (acc_ack) begin
            state <= S_UNLINK;
          end else if (cmd.fence_open && alloc.defer_room) begin
            write_valid <= 1'b1;
          end
        end

        S_UNLINK: begin
          if (alloc.req && alloc.ack) begin
            unlink_mask[unlink_pool] <= 1'b0;
          end else if (unlink_mask == '0) begin
            status <= ST_OK;
            state  <= S_DONE;
          end
        end

        S_DONE: begin
          state <= S_IDLE;
        end

        default: state <= S_IDLE;
      endcase
    end
  end

endmodule

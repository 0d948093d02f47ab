// Route update engine

module fhd_rupd
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          fhd_cmd_if.engine  cmd,
          fhd_bank_if.engine root_port,
          fhd_bank_if.engine node_port  [LEVELS],
          fhd_bank_if.engine result_port,
          fhd_alloc_if.rupd  alloc
);

  // Banks are numbered like pools, with the root table last
  localparam int unsigned BANKS = POOLS + 1;
  localparam int unsigned BANK_ROOT = POOLS;
  localparam int unsigned BANK_W = 4;
  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned LENGTH_W = 7;
  localparam int unsigned COUNT_W = BLOCK_WORDS_W;
  localparam int unsigned INT_INDEX_W = 6;
  localparam int unsigned EXT_INDEX_W = 6;

  typedef enum logic [4:0] {
    S_IDLE,
    S_PREP,
    S_ROOT_READ,
    S_ROOT_WAIT,
    S_NODE_READ,
    S_NODE_WAIT,
    S_NODE_COUNT,
    S_NODE_DECIDE,
    S_ALLOC,
    S_ROLLBACK,
    S_FRESH,
    S_COPY_NEXT,
    S_COPY_READ,
    S_COPY_WAIT,
    S_COPY_WRITE,
    S_PUBLISH,
    S_UNLINK,
    S_DONE
  } state_e;

  state_e                                       state;
  status_e                                      status;

  // Command in hand
  opcode_e                                      opcode;
  family_e                                      family;
  logic    [       VRF_W-1:0]                   vrf;
  logic    [  NEXT_HOP_W-1:0]                   next_hop;
  logic    [  TRIE_KEY_W-1:0]                   key;
  logic    [    LENGTH_W-1:0]                   length;
  logic    [     LEVEL_W-1:0]                   prefix_level;
  logic                                         long_prefix;
  logic                                         last_level;
  logic    [ INT_INDEX_W-1:0]                   int_index;

  // Walk
  logic    [     LEVEL_W-1:0]                   level;
  logic    [ NODE_ADDR_W-1:0]                   node_addr;
  node_t                                        node;
  logic    [     COUNT_W-1:0]                   int_total;
  logic    [     COUNT_W-1:0]                   int_below;
  logic    [     COUNT_W-1:0]                   ext_total;
  logic    [     COUNT_W-1:0]                   ext_below;
  logic                                         int_present;
  logic                                         ext_present;
  logic    [     COUNT_W-1:0]                   result_rank;

  // Blocks
  logic                                         from_root;
  logic                                         branch;
  logic    [     LEVEL_W-1:0]                   first_level;
  logic    [       POOLS-1:0]                   need_mask;
  logic    [       POOLS-1:0]                   taken_mask;
  logic    [       POOLS-1:0][BLOCK_ADDR_W-1:0] block_base;
  logic                                         unlink_valid;
  block_t                                       unlink_block;

  // Copy
  logic    [      POOL_W-1:0]                   copy_pool;
  logic    [     CLASS_W-1:0]                   copy_class;
  logic    [BLOCK_ADDR_W-1:0]                   copy_src;
  logic    [     COUNT_W-1:0]                   copy_count;
  logic    [     COUNT_W-1:0]                   copy_rank;
  logic    [     COUNT_W-1:0]                   copy_index;
  logic    [     COUNT_W-1:0]                   copy_offset;
  logic    [       POOLS-1:0]                   fresh_pending;

  // Single bank access in flight
  logic                                         acc_valid;
  logic    [      BANK_W-1:0]                   acc_bank;
  logic                                         acc_we;
  logic    [BLOCK_ADDR_W-1:0]                   acc_addr;
  logic    [      NODE_W-1:0]                   acc_wdata;
  logic                                         acc_ack;
  logic                                         acc_rvalid;
  logic    [      NODE_W-1:0]                   acc_rdata;

  // Per-bank requests of this engine
  logic    [       BANKS-1:0]                   own_req;
  logic    [       BANKS-1:0]                   own_we;
  logic    [BLOCK_ADDR_W-1:0]                   own_addr      [BANKS];
  logic    [      NODE_W-1:0]                   own_wdata     [BANKS];
  logic    [       BANKS-1:0]                   own_ack;
  logic    [       BANKS-1:0]                   own_rvalid;
  logic    [      NODE_W-1:0]                   bank_rdata    [BANKS];
  logic    [       POOLS-1:0]                   link_req;
  logic    [       POOLS-1:0]                   link_ack;
  logic    [       POOLS-1:0]                   link_rvalid;

  logic    [      NODE_W-1:0]                   fresh_word    [POOLS];
  logic    [       POOLS-1:0]                   alloc_pending;
  logic    [      POOL_W-1:0]                   alloc_pool;
  logic    [      POOL_W-1:0]                   rollback_pool;
  logic    [     LEVEL_W-1:0]                   prep_level;
  logic    [             2:0]                   prep_relative;
  logic    [ EXT_INDEX_W-1:0]                   prep_chunk;
  logic    [ EXT_INDEX_W-1:0]                   level_chunk;
  logic    [BLOCK_ADDR_W-1:0]                   copy_dst;
  root_t                                        root_word;
  node_t                                        publish_node;

  function automatic logic [COUNT_W-1:0] popcount(input logic [EXT_BITMAP_W-1:0] bits);
    popcount = '0;
    for (int unsigned index = 0; index < EXT_BITMAP_W; index++) begin
      popcount += COUNT_W'(bits[index]);
    end
  endfunction

  // Six key bits that a level consumes
  function automatic logic [EXT_INDEX_W-1:0] chunk_of(input logic [TRIE_KEY_W-1:0] trie_key,
                                                      input logic [LEVEL_W-1:0] at_level);
    chunk_of = '0;
    for (int unsigned index = 0; index < LEVELS; index++) begin
      if (at_level == LEVEL_W'(index)) begin
        chunk_of = trie_key[TRIE_KEY_W-1-STRIDE*index-:STRIDE];
      end
    end
  endfunction

  // Level whose node holds a trie length, with /66 kept at level 10
  function automatic logic [LEVEL_W-1:0] level_of(input logic [LENGTH_W-1:0] trie_length);
    level_of = '0;
    for (int unsigned index = 1; index < LEVELS; index++) begin
      if (32'(trie_length) >= STRIDE * index) begin
        level_of = LEVEL_W'(index);
      end
    end
  endfunction

  function automatic logic [TRIE_KEY_W-1:0] prefix_mask(input logic [LENGTH_W-1:0] trie_length);
    for (int unsigned index = 0; index < TRIE_KEY_W; index++) begin
      prefix_mask[index] = (TRIE_KEY_W - 1 - index) < 32'(trie_length);
    end
  endfunction

  // Capture a command
  assign cmd.ready = (state == S_IDLE);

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
    end else if (state == S_PREP) begin
      key <= key & prefix_mask(length);
    end
  end

  // Locate the prefix inside its node
  always_comb begin
    prep_level = level_of(length);
    prep_relative = 3'(length - LENGTH_W'(STRIDE) * LENGTH_W'(prep_level));
    prep_chunk = chunk_of(key, prep_level);
    level_chunk = chunk_of(key, level);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefix_level <= '0;
      long_prefix <= 1'b0;
      last_level <= 1'b0;
      int_index <= '0;
    end else if (state == S_PREP) begin
      prefix_level <= prep_level;
      long_prefix  <= (length == LENGTH_W'(MAX_V6_LENGTH));
      last_level   <= (prep_level == LEVEL_W'(LEVELS - 1));
      if (length == LENGTH_W'(MAX_V6_LENGTH)) begin
        int_index <= '0;
      end else begin
        int_index <= INT_INDEX_W'((7'd1 << prep_relative) - 7'd1)
            + INT_INDEX_W'({1'b0, prep_chunk} >> (3'(STRIDE) - prep_relative));
      end
    end
  end

  // Count bitmap bits around the key's position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_present <= 1'b0;
      ext_present <= 1'b0;
    end else if (state == S_NODE_COUNT) begin
      int_total <= popcount({1'b0, node.int_bitmap});
      int_below <= popcount(
          {1'b0, node.int_bitmap & ((INT_BITMAP_W'(1'b1) << int_index) - INT_BITMAP_W'(1'b1))}
      );
      ext_total <= popcount(node.ext_bitmap);
      ext_below <= popcount(
          node.ext_bitmap & ((EXT_BITMAP_W'(1'b1) << level_chunk) - EXT_BITMAP_W'(1'b1))
      );
      int_present <= node.int_bitmap[int_index];
      ext_present <= node.ext_bitmap[level_chunk];
    end
  end

  // Place of the prefix's result, with /66 results after the internal ones
  assign result_rank = long_prefix ? int_total + ext_below : int_below;

  // Build fresh path nodes
  for (genvar node_level = 0; node_level < LEVELS; node_level++) begin : g_fresh
    node_t word;

    always_comb begin
      word = '0;
      if (LEVEL_W'(unsigned'(node_level)) < prefix_level) begin
        word.ext_bitmap = EXT_BITMAP_W'(1'b1) << chunk_of(key, LEVEL_W'(unsigned'(node_level)));
        if (unsigned'(node_level) + 1 < LEVELS) begin
          word.child_base = CHILD_BASE_W'(block_base[node_level+1]);
        end
      end else if (LEVEL_W'(unsigned'(node_level)) == prefix_level) begin
        if (long_prefix) begin
          word.ext_bitmap = EXT_BITMAP_W'(1'b1) << chunk_of(key, LEVEL_W'(unsigned'(node_level)));
        end else begin
          word.int_bitmap = INT_BITMAP_W'(1'b1) << int_index;
        end
        word.result_base = block_base[POOL_RESULT];
      end
    end

    assign fresh_word[node_level] = word;
  end

  assign fresh_word[POOL_RESULT] = NODE_W'(next_hop);

  // Pick the next pool to allocate from and the next block to return
  always_comb begin
    alloc_pending = need_mask & ~taken_mask;
    alloc_pool = '0;
    rollback_pool = '0;
    for (int unsigned pool = POOLS; pool > 0; pool--) begin
      if (alloc_pending[pool-1]) begin
        alloc_pool = POOL_W'(pool - 1);
      end
      if (taken_mask[pool-1]) begin
        rollback_pool = POOL_W'(pool - 1);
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
    if (state == S_ALLOC) begin
      alloc.req = |alloc_pending;
    end else if (state == S_ROLLBACK) begin
      alloc.req = |taken_mask;
      alloc.op = BLOCK_FREE;
      alloc.pool = rollback_pool;
      alloc.size_class = (rollback_pool == copy_pool) ? copy_class : '0;
      alloc.base = block_base[rollback_pool];
    end else if (state == S_UNLINK) begin
      alloc.req = unlink_valid;
      alloc.op = BLOCK_DEFER;
      alloc.pool = unlink_block.pool;
      alloc.size_class = unlink_block.size_class;
      alloc.base = unlink_block.base;
    end
  end

  // Publishing words
  assign copy_dst  = block_base[copy_pool];
  assign root_word = '{valid: 1'b1, ptr: ROOT_PTR_W'(block_base[0])};

  always_comb begin
    publish_node = node;
    if (branch) begin
      publish_node.ext_bitmap[level_chunk] = 1'b1;
      publish_node.child_base = CHILD_BASE_W'(copy_dst);
    end else begin
      if (long_prefix) begin
        publish_node.ext_bitmap[level_chunk] = 1'b1;
      end else begin
        publish_node.int_bitmap[int_index] = 1'b1;
      end
      publish_node.result_base = copy_dst;
    end
  end

  // Route the engine's accesses to the banks
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      own_req[bank] = acc_valid && (acc_bank == BANK_W'(bank));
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
      link_req[pool] = alloc.mem_req && (alloc.mem_pool == POOL_W'(pool));
    end
    acc_ack = own_ack[acc_bank];
    acc_rvalid = own_rvalid[acc_bank];
    acc_rdata = bank_rdata[acc_bank];
  end

  for (genvar node_level = 0; node_level < LEVELS; node_level++) begin : g_node_port
    fhd_rupd_port_mux #(
        .PORT_ADDR_W(NODE_ADDR_W),
        .PORT_DATA_W(NODE_W),
        .WORD_W(NODE_W)
    ) u_mux (
        .clk(clk),
        .rst_n(rst_n),
        .own_req(own_req[node_level]),
        .own_we(own_we[node_level]),
        .own_addr(own_addr[node_level]),
        .own_wdata(own_wdata[node_level]),
        .own_ack(own_ack[node_level]),
        .own_rvalid(own_rvalid[node_level]),
        .link_req(link_req[node_level]),
        .link_we(alloc.mem_we),
        .link_addr(alloc.mem_addr),
        .link_wdata(alloc.mem_wdata),
        .link_ack(link_ack[node_level]),
        .link_rvalid(link_rvalid[node_level]),
        .rdata(bank_rdata[node_level]),
        .port(node_port[node_level])
    );
  end

  fhd_rupd_port_mux #(
      .PORT_ADDR_W(RESULT_ADDR_W),
      .PORT_DATA_W(RESULT_W),
      .WORD_W(NODE_W)
  ) u_result_mux (
      .clk(clk),
      .rst_n(rst_n),
      .own_req(own_req[POOL_RESULT]),
      .own_we(own_we[POOL_RESULT]),
      .own_addr(own_addr[POOL_RESULT]),
      .own_wdata(own_wdata[POOL_RESULT]),
      .own_ack(own_ack[POOL_RESULT]),
      .own_rvalid(own_rvalid[POOL_RESULT]),
      .link_req(link_req[POOL_RESULT]),
      .link_we(alloc.mem_we),
      .link_addr(alloc.mem_addr),
      .link_wdata(alloc.mem_wdata),
      .link_ack(link_ack[POOL_RESULT]),
      .link_rvalid(link_rvalid[POOL_RESULT]),
      .rdata(bank_rdata[POOL_RESULT]),
      .port(result_port)
  );

  // The root table is never shared with the allocator
  assign root_port.req = own_req[BANK_ROOT];
  assign root_port.we = own_we[BANK_ROOT];
  assign root_port.addr = ROOT_INDEX_W'(own_addr[BANK_ROOT]);
  assign root_port.wdata = ROOT_W'(own_wdata[BANK_ROOT]);
  assign own_ack[BANK_ROOT] = root_port.ack;
  assign own_rvalid[BANK_ROOT] = root_port.rvalid;
  assign bank_rdata[BANK_ROOT] = NODE_W'(root_port.rdata);

  // Return link words to the allocator
  always_comb begin
    alloc.mem_ack = |link_ack;
    alloc.mem_rvalid = |link_rvalid;
    alloc.mem_rdata = '0;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      if (link_rvalid[pool]) begin
        alloc.mem_rdata = bank_rdata[pool][LINK_W-1:0];
      end
    end
  end

  // Outcome
  assign cmd.publish = (state == S_PUBLISH) && acc_ack;
  assign cmd.done = (state == S_DONE);
  assign cmd.status = status;
  assign cmd.detail = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      status <= ST_OK;
      acc_valid <= 1'b0;
      acc_bank <= '0;
      acc_we <= 1'b0;
      need_mask <= '0;
      taken_mask <= '0;
      fresh_pending <= '0;
      unlink_valid <= 1'b0;
      from_root <= 1'b0;
      branch <= 1'b0;
      level <= '0;
      first_level <= '0;
      copy_pool <= '0;
      copy_class <= '0;
      copy_count <= '0;
      copy_rank <= '0;
      copy_index <= '0;
      copy_offset <= '0;
    end else begin
      if (acc_ack) begin
        acc_valid <= 1'b0;
      end
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        if (fresh_pending[pool] && own_ack[pool]) begin
          fresh_pending[pool] <= 1'b0;
        end
      end

      case (state)
        S_IDLE: begin
          if (cmd.valid) begin
            need_mask <= '0;
            taken_mask <= '0;
            unlink_valid <= 1'b0;
            from_root <= 1'b0;
            branch <= 1'b0;
            if (cmd.cmd.opcode == OP_ROUTE_INSERT || cmd.cmd.opcode == OP_ROUTE_REPLACE) begin
              state <= S_PREP;
            end else begin
              status <= ST_NOT_FOUND;
              state  <= S_DONE;
            end
          end
        end

        // Read the VRF root
        S_PREP: begin
          acc_valid <= 1'b1;
          acc_bank <= BANK_W'(BANK_ROOT);
          acc_we <= 1'b0;
          acc_addr <= BLOCK_ADDR_W'({family, vrf});
          state <= S_ROOT_READ;
        end

        S_ROOT_READ: begin
          if (acc_ack) begin
            state <= S_ROOT_WAIT;
          end
        end

        S_ROOT_WAIT: begin
          if (acc_rvalid) begin
            if (acc_rdata[ROOT_W-1]) begin
              level <= '0;
              node_addr <= NODE_ADDR_W'(acc_rdata[ROOT_PTR_W-1:0]);
              acc_valid <= 1'b1;
              acc_bank <= '0;
              acc_addr <= BLOCK_ADDR_W'(acc_rdata[ROOT_PTR_W-1:0]);
              state <= S_NODE_READ;
            end else if (opcode == OP_ROUTE_INSERT) begin
              // Start a new VRF from a fresh root
              from_root <= 1'b1;
              branch <= 1'b1;
              first_level <= '0;
              for (int unsigned pool = 0; pool < POOLS; pool++) begin
                need_mask[pool] <= (pool == POOL_RESULT) || (LEVEL_W'(pool) <= prefix_level);
              end
              copy_pool <= '0;
              copy_class <= '0;
              copy_src <= '0;
              copy_count <= COUNT_W'(1);
              copy_rank <= '0;
              state <= S_ALLOC;
            end else begin
              status <= ST_NOT_FOUND;
              state  <= S_DONE;
            end
          end
        end

        S_NODE_READ: begin
          if (acc_ack) begin
            state <= S_NODE_WAIT;
          end
        end

        S_NODE_WAIT: begin
          if (acc_rvalid) begin
            node  <= acc_rdata;
            state <= S_NODE_COUNT;
          end
        end

        S_NODE_COUNT: begin
          state <= S_NODE_DECIDE;
        end

        S_NODE_DECIDE: begin
          if (level == prefix_level) begin
            if ((long_prefix ? ext_present : int_present) == (opcode == OP_ROUTE_REPLACE)) begin
              if (opcode == OP_ROUTE_REPLACE) begin
                // Overwrite the result word in place
                acc_bank <= BANK_W'(POOL_RESULT);
                acc_we <= 1'b1;
                acc_addr <= node.result_base + BLOCK_ADDR_W'(result_rank);
                acc_wdata <= NODE_W'(next_hop);
                state <= S_PUBLISH;
              end else begin
                // Copy the result array with the new result at its rank
                copy_pool <= POOL_W'(POOL_RESULT);
                copy_src <= node.result_base;
                copy_count <= int_total + (last_level ? ext_total : '0) + 1'b1;
                copy_class <= class_of(int_total + (last_level ? ext_total : '0) + 1'b1);
                copy_rank <= result_rank;
                need_mask <= POOLS'(1'b1) << POOL_RESULT;
                unlink_valid <= (int_total + (last_level ? ext_total : '0)) != '0;
                unlink_block <= '{
                    pool: POOL_W'(POOL_RESULT),
                    base: node.result_base,
                    size_class: class_of(int_total + (last_level ? ext_total : '0))
                };
                state <= S_ALLOC;
              end
            end else begin
              status <= (opcode == OP_ROUTE_REPLACE) ? ST_NOT_FOUND : ST_EXISTS;
              state  <= S_DONE;
            end
          end else if (ext_present) begin
            level <= level + 1'b1;
            node_addr <= node.child_base + NODE_ADDR_W'(ext_below);
            acc_valid <= 1'b1;
            acc_bank <= level + 1'b1;
            acc_we <= 1'b0;
            acc_addr <= BLOCK_ADDR_W'(node.child_base + NODE_ADDR_W'(ext_below));
            state <= S_NODE_READ;
          end else if (opcode == OP_ROUTE_INSERT) begin
            // Hang a fresh path below this node, copying its child array
            branch <= 1'b1;
            first_level <= level + 1'b1;
            for (int unsigned pool = 0; pool < POOLS; pool++) begin
              need_mask[pool] <= (pool == POOL_RESULT)
                  || ((LEVEL_W'(pool) > level) && (LEVEL_W'(pool) <= prefix_level));
            end
            copy_pool <= level + 1'b1;
            copy_src <= BLOCK_ADDR_W'(node.child_base);
            copy_count <= ext_total + 1'b1;
            copy_class <= class_of(ext_total + 1'b1);
            copy_rank <= ext_below;
            unlink_valid <= ext_total != '0;
            unlink_block <= '{
                pool: level + 1'b1,
                base: BLOCK_ADDR_W'(node.child_base),
                size_class: class_of(ext_total)
            };
            state <= S_ALLOC;
          end else begin
            status <= ST_NOT_FOUND;
            state  <= S_DONE;
          end
        end

        // Take every block before anything is written
        S_ALLOC: begin
          if (alloc.req && alloc.ack) begin
            if (alloc.granted) begin
              taken_mask[alloc_pool] <= 1'b1;
              block_base[alloc_pool] <= alloc.grant_base;
            end else begin
              state <= S_ROLLBACK;
            end
          end else if (alloc_pending == '0) begin
            fresh_pending <= branch ? need_mask & ~(POOLS'(1'b1) << first_level) : '0;
            state <= S_FRESH;
          end
        end

        // Return blocks that were never reachable
        S_ROLLBACK: begin
          if (alloc.req && alloc.ack) begin
            taken_mask[rollback_pool] <= 1'b0;
          end else if (taken_mask == '0) begin
            status <= ST_NO_SPACE;
            state  <= S_DONE;
          end
        end

        S_FRESH: begin
          if (fresh_pending == '0) begin
            copy_index <= '0;
            copy_offset <= '0;
            state <= S_COPY_NEXT;
          end
        end

        S_COPY_NEXT: begin
          acc_bank <= copy_pool;
          if (copy_index == copy_count) begin
            acc_valid <= 1'b0;
            acc_we <= 1'b1;
            if (from_root) begin
              acc_bank  <= BANK_W'(BANK_ROOT);
              acc_addr  <= BLOCK_ADDR_W'({family, vrf});
              acc_wdata <= NODE_W'(root_word);
            end else begin
              acc_bank  <= level;
              acc_addr  <= BLOCK_ADDR_W'(node_addr);
              acc_wdata <= publish_node;
            end
            state <= S_PUBLISH;
          end else if (copy_index == copy_rank) begin
            acc_valid <= 1'b1;
            acc_we <= 1'b1;
            acc_addr <= copy_dst + BLOCK_ADDR_W'(copy_index);
            acc_wdata <= fresh_word[copy_pool];
            state <= S_COPY_WRITE;
          end else begin
            acc_valid <= 1'b1;
            acc_we <= 1'b0;
            acc_addr <= copy_src + BLOCK_ADDR_W'(copy_offset);
            state <= S_COPY_READ;
          end
        end

        S_COPY_READ: begin
          if (acc_ack) begin
            state <= S_COPY_WAIT;
          end
        end

        S_COPY_WAIT: begin
          if (acc_rvalid) begin
            acc_valid <= 1'b1;
            acc_we <= 1'b1;
            acc_addr <= copy_dst + BLOCK_ADDR_W'(copy_index);
            acc_wdata <= acc_rdata;
            copy_offset <= copy_offset + 1'b1;
            state <= S_COPY_WRITE;
          end
        end

        S_COPY_WRITE: begin
          if (acc_ack) begin
            copy_index <= copy_index + 1'b1;
            state <= S_COPY_NEXT;
          end
        end

        // Raise the publishing write only while the fence is open
        S_PUBLISH: begin
          if (acc_ack) begin
            state <= S_UNLINK;
          end else if (cmd.fence_open) begin
            acc_valid <= 1'b1;
          end
        end

        S_UNLINK: begin
          if (alloc.req && alloc.ack) begin
            unlink_valid <= 1'b0;
          end else if (!unlink_valid) begin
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

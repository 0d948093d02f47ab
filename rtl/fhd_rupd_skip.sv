// Route update skip row split and merge

module fhd_rupd_skip
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  skip_mode_e                                                 mode,
    input  logic                                                       read_go,
    input  logic                                                       write_go,
    input  logic                                                       cancel,
    output logic                                                       read_done,
    output logic                                                       write_done,
    input  logic                   [ TRIE_KEY_W-1:0]                   key,
    input  logic                   [ NEXT_HOP_W-1:0]                   next_hop,
    input  logic                   [    LEVEL_W-1:0]                   prefix_level,
    input  logic                                                       long_prefix,
    input  logic                                                       slash48,
    input  logic                   [INT_INDEX_W-1:0]                   int_index,
    input  logic                   [    LEVEL_W-1:0]                   level,
    input  logic                   [NODE_ADDR_W-1:0]                   node_addr,
    // The reserved bits of a skip row are never read
    /* verilator lint_off UNUSEDSIGNAL */
    input  skip_t                                                      skip_fields,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   [    LEVEL_W-1:0]                   split_level,
    input  node7_t                                                     node_cleared,
    input  logic                                                       above_valid,
    input  logic                   [    LEVEL_W-1:0]                   above_level,
    input  logic                   [NODE_ADDR_W-1:0]                   above_addr,
    input  skip_t                                                      above_fields,
    input  logic                   [    LEVEL_W-1:0]                   survivor_level,
    input  logic                   [NODE_ADDR_W-1:0]                   survivor_addr,
    input  logic                   [    COUNT_W-1:0]                   survivor_rank,
    input  node7_t                                                     survivor_cleared,
    input  logic                                                       survivor_above_valid,
    input  logic                   [    LEVEL_W-1:0]                   survivor_above_level,
    input  logic                   [NODE_ADDR_W-1:0]                   survivor_above_addr,
    input  skip_t                                                      survivor_above_fields,
    input  logic                   [      POOLS-1:0]                   empty_unlink_mask,
    input  logic                   [      POOLS-1:0][BLOCK_ADDR_W-1:0] empty_unlink_base,
    input  logic                   [      POOLS-1:0][     CLASS_W-1:0] empty_unlink_class,
    input  logic                   [      POOLS-1:0][BLOCK_ADDR_W-1:0] block_base,
    output logic                   [      POOLS-1:0]                   need_mask,
    output logic                   [     POOL_W-1:0]                   wide_pool,
    output logic                   [    CLASS_W-1:0]                   wide_class,
    output logic                   [      POOLS-1:0]                   unlink_mask,
    output logic                   [      POOLS-1:0][BLOCK_ADDR_W-1:0] unlink_base,
    output logic                   [      POOLS-1:0][     CLASS_W-1:0] unlink_class,
    output logic                   [    LEVEL_W-1:0]                   publish_level,
    output logic                   [NODE_ADDR_W-1:0]                   publish_addr,
    output node7_t                                                     publish_word,
    output logic                                                       bad_row,
           fhd_rupd_access_if.unit                                     access
);

  localparam int unsigned WRITES = 5;
  localparam int unsigned WRITE_INDEX_W = 3;

  typedef enum logic [2:0] {
    K_IDLE,
    K_READ,
    K_WAIT,
    K_HOLD,
    K_WRITE,
    K_NEXT
  } state_e;

  state_e                     state;
  logic   [       WORD_W-1:0] read_word;
  node7_t                     read_row;
  logic   [WRITE_INDEX_W-1:0] write_index;

  // Reads and writes of the command
  logic                       read_valid;
  logic   [      LEVEL_W-1:0] read_level;
  logic   [  NODE_ADDR_W-1:0] read_addr;
  logic   [       WRITES-1:0] write_valid;
  logic   [       BANK_W-1:0] write_bank    [WRITES];
  logic   [ BLOCK_ADDR_W-1:0] write_addr    [WRITES];
  logic   [       WORD_W-1:0] write_word    [WRITES];

  // Split terms
  logic   [      LEVEL_W-1:0] chain_end;
  logic   [      LEVEL_W-1:0] upper_levels;
  logic   [      LEVEL_W-1:0] lower_levels;
  logic                       ends_inside;
  logic                       short_lower;
  logic   [  EXT_INDEX_W-1:0] old_chunk;
  logic   [  EXT_INDEX_W-1:0] new_chunk;
  logic                       old_high;
  logic   [   SKIP_KEY_W-1:0] lower_key;
  logic   [   SKIP_KEY_W-1:0] branch_key;
  node7_t                     split_node;
  node7_t                     prefix_node;
  node7_t                     old_row;
  node7_t                     new_row;

  // Merge terms, of which only the child fields and the chain fields of the rows are read
  /* verilator lint_off UNUSEDSIGNAL */
  node7_t                     empty_node;
  skip_t                      top_fields;
  skip_t                      child_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       from_survivor;
  logic   [      LEVEL_W-1:0] empty_level;
  logic   [  NODE_ADDR_W-1:0] empty_addr;
  logic   [  NODE_ADDR_W-1:0] child_addr;
  logic                       top_valid;
  logic   [      LEVEL_W-1:0] top_level;
  logic   [  NODE_ADDR_W-1:0] top_addr;
  logic                       child_skip;
  logic                       child_copy;
  logic   [      LEVEL_W-1:0] merged_levels;
  logic   [   SKIP_KEY_W-1:0] merged_key;
  logic   [  NODE_ADDR_W-1:0] merged_target;

  assign read_row = node7_t'(read_word);

  // Split the skip row at split_level. A key that leaves the chain there gets a node with two
  // children, and a prefix that ends there gets a node with the prefix and one child.
  always_comb begin
    chain_end = level + LEVEL_W'(skip_fields.levels);
    upper_levels = split_level - level;
    lower_levels = chain_end - split_level - 1'b1;
    ends_inside = (split_level == prefix_level);
    short_lower = (lower_levels == '0);
    old_chunk = skip_chunk(skip_fields.key, upper_levels);
    new_chunk = chunk_of(key, split_level);
    old_high = old_chunk > new_chunk;
    lower_key = skip_fields.key << (STRIDE * (32'(upper_levels) + 1));
    branch_key = key_window(key, split_level + 1'b1);

    // Node that holds the new prefix, at the prefix level
    prefix_node = '0;
    if (long_prefix) begin
      prefix_node.node.ext_bitmap = EXT_BITMAP_W'(1'b1) << chunk_of(key, prefix_level);
    end else if (slash48) begin
      prefix_node.slash48_bitmap = SLASH48_BITMAP_W'(1'b1) << chunk_of(key, prefix_level);
    end else begin
      prefix_node.node.int_bitmap = INT_BITMAP_W'(1'b1) << int_index;
    end
    prefix_node.node.result_base = block_base[POOL_RESULT];

    // New node at the split level
    split_node = '0;
    split_node.node.ext_bitmap = EXT_BITMAP_W'(1'b1) << old_chunk;
    if (ends_inside) begin
      split_node = prefix_node;
      split_node.node.ext_bitmap = EXT_BITMAP_W'(1'b1) << old_chunk;
      split_node.node.child_base = short_lower ? skip_fields.target
          : CHILD_BASE_W'(block_base[split_level+1'b1]);
    end else begin
      split_node.node.ext_bitmap[new_chunk] = 1'b1;
      split_node.node.child_base = CHILD_BASE_W'(block_base[split_level+1'b1]);
    end

    // Rest of the old chain below the split, or the target itself right below it
    old_row = short_lower ? read_row : skip_row(lower_levels, lower_key, skip_fields.target);

    // New branch below the split, as one skip row when it passes levels
    new_row = prefix_node;
    if (prefix_level != split_level + 1'b1) begin
      new_row = skip_row(prefix_level - split_level - 1'b1, branch_key,
                         CHILD_BASE_W'(block_base[prefix_level]));
    end
  end

  // Merge the chain through the emptied node with the skip row above and the child below
  always_comb begin
    from_survivor = (mode == SKIP_MERGE_SURVIVOR);
    empty_level = from_survivor ? survivor_level : level;
    empty_addr = from_survivor ? survivor_addr : node_addr;
    empty_node = from_survivor ? survivor_cleared : node_cleared;
    child_addr = empty_node.node.child_base;
    if (from_survivor && survivor_rank == '0) begin
      child_addr = child_addr + 1'b1;
    end
    top_valid  = from_survivor ? survivor_above_valid : above_valid;
    top_level  = from_survivor ? survivor_above_level : above_level;
    top_addr   = from_survivor ? survivor_above_addr : above_addr;
    top_fields = from_survivor ? survivor_above_fields : above_fields;
    if (!top_valid) begin
      top_level  = empty_level;
      top_addr   = empty_addr;
      top_fields = '0;
    end
    child_fields = skip_t'(read_row.node);
    child_skip = read_row.skip;
    child_copy = from_survivor && !child_skip;
    merged_levels = LEVEL_W'(top_fields.levels) + 1'b1
        + (child_skip ? LEVEL_W'(child_fields.levels) : '0);
    merged_key = top_fields.key | ((SKIP_KEY_W'(lowest_set(empty_node.node.ext_bitmap)) <<
                                    (SKIP_KEY_W - STRIDE)) >> (STRIDE * 32'(top_fields.levels)));
    if (child_skip) begin
      merged_key = merged_key | (child_fields.key >> (STRIDE * (32'(top_fields.levels) + 1)));
    end
    merged_target = child_skip ? child_fields.target
        : child_copy ? NODE_ADDR_W'(block_base[empty_level+1'b1]) : child_addr;
  end

  // Blocks, writes and the publishing word of each mode
  always_comb begin
    need_mask = '0;
    wide_pool = '0;
    wide_class = '0;
    unlink_mask = '0;
    unlink_base = '0;
    unlink_class = '0;
    read_valid = 1'b0;
    read_level = '0;
    read_addr = '0;
    write_valid = '0;
    for (int unsigned index = 0; index < WRITES; index++) begin
      write_bank[index] = '0;
      write_addr[index] = '0;
      write_word[index] = '0;
    end
    publish_level = '0;
    publish_addr  = '0;
    publish_word  = '0;

    if (mode == SKIP_SPLIT) begin
      // Read the target when it moves into the new two-row child array
      read_valid = !ends_inside && short_lower;
      read_level = chain_end;
      read_addr = skip_fields.target;
      wide_pool = POOL_W'(split_level + 1'b1);
      wide_class = ends_inside ? '0 : CLASS_W'(1);
      need_mask[POOL_RESULT] = 1'b1;
      need_mask[split_level] = (upper_levels != '0);
      need_mask[split_level+1'b1] = !ends_inside || !short_lower;
      if (!ends_inside && prefix_level != split_level + 1'b1) begin
        need_mask[prefix_level] = 1'b1;
      end
      if (read_valid) begin
        unlink_mask[chain_end] = 1'b1;
        unlink_base[chain_end] = BLOCK_ADDR_W'(skip_fields.target);
      end

      write_valid[0] = (upper_levels != '0);
      write_bank[0]  = BANK_W'(split_level);
      write_addr[0]  = block_base[split_level];
      write_word[0]  = WORD_W'(split_node);
      write_valid[1] = !ends_inside || !short_lower;
      write_bank[1]  = BANK_W'(split_level + 1'b1);
      write_addr[1]  = block_base[split_level+1'b1] + BLOCK_ADDR_W'(!ends_inside && old_high);
      write_word[1]  = WORD_W'(old_row);
      write_valid[2] = !ends_inside;
      write_bank[2]  = BANK_W'(split_level + 1'b1);
      write_addr[2]  = block_base[split_level+1'b1] + BLOCK_ADDR_W'(!old_high);
      write_word[2]  = WORD_W'(new_row);
      write_valid[3] = !ends_inside && (prefix_level != split_level + 1'b1);
      write_bank[3]  = BANK_W'(prefix_level);
      write_addr[3]  = block_base[prefix_level];
      write_word[3]  = WORD_W'(prefix_node);
      write_valid[4] = 1'b1;
      write_bank[4]  = BANK_W'(POOL_RESULT);
      write_addr[4]  = block_base[POOL_RESULT];
      write_word[4]  = WORD_W'(next_hop);

      // Rewrite the skip row in place, shortened above the new node or as the node itself
      publish_level  = level;
      publish_addr   = node_addr;
      publish_word   = split_node;
      if (upper_levels != '0) begin
        publish_word =
            skip_row(upper_levels, skip_fields.key, CHILD_BASE_W'(block_base[split_level]));
      end
    end else if (mode != SKIP_NONE) begin
      read_valid = 1'b1;
      read_level = empty_level + 1'b1;
      read_addr = child_addr;
      wide_pool = POOL_W'(empty_level + 1'b1);
      need_mask[empty_level+1'b1] = child_copy;
      write_valid[0] = child_copy;
      write_bank[0] = BANK_W'(empty_level + 1'b1);
      write_addr[0] = block_base[empty_level+1'b1];
      write_word[0] = read_word;

      // Unlink the emptied node's own block when a skip row above points at it
      if (from_survivor) begin
        unlink_mask  = empty_unlink_mask;
        unlink_base  = empty_unlink_base;
        unlink_class = empty_unlink_class;
      end else begin
        unlink_mask[POOL_RESULT] = 1'b1;
        unlink_base[POOL_RESULT] = empty_unlink_base[POOL_RESULT];
        if (child_skip) begin
          unlink_mask[empty_level+1'b1] = 1'b1;
          unlink_base[empty_level+1'b1] = BLOCK_ADDR_W'(empty_node.node.child_base);
        end
      end
      if (top_valid) begin
        unlink_mask[empty_level]  = 1'b1;
        unlink_base[empty_level]  = BLOCK_ADDR_W'(empty_addr);
        unlink_class[empty_level] = '0;
      end

      publish_level = top_level;
      publish_addr  = top_addr;
      publish_word  = skip_row(merged_levels, merged_key, merged_target);
    end
  end

  // Refuse a row read here that is typed as a skip row and would pass the last level, because
  // a split copies it and a merge absorbs its chain
  assign bad_row = read_valid && read_row.skip && !skip_levels_ok(
      32'(read_level), child_fields.levels
  );

  // Pass through the writes in order
  assign access.req = (state == K_READ) || (state == K_WRITE);
  assign access.we = (state == K_WRITE);

  always_comb begin
    access.bank  = BANK_W'(read_level);
    access.addr  = BLOCK_ADDR_W'(read_addr);
    access.wdata = '0;
    if (state == K_WRITE) begin
      access.bank  = write_bank[write_index];
      access.addr  = write_addr[write_index];
      access.wdata = write_word[write_index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= K_IDLE;
      read_done <= 1'b0;
      write_done <= 1'b0;
      write_index <= '0;
    end else begin
      read_done  <= 1'b0;
      write_done <= 1'b0;
      case (state)
        K_IDLE: begin
          if (read_go) begin
            if (read_valid) begin
              state <= K_READ;
            end else begin
              read_done <= 1'b1;
              state <= K_HOLD;
            end
          end
        end

        K_READ: begin
          if (access.ack) begin
            state <= K_WAIT;
          end
        end

        K_WAIT: begin
          if (access.rvalid) begin
            read_word <= access.rdata;
            read_done <= 1'b1;
            state <= K_HOLD;
          end
        end

        // Wait for the blocks, or drop the command when it is refused
        K_HOLD: begin
          if (cancel) begin
            state <= K_IDLE;
          end else if (write_go) begin
            write_index <= '0;
            state <= K_NEXT;
          end
        end

        K_NEXT: begin
          if (write_index == WRITE_INDEX_W'(WRITES)) begin
            write_done <= 1'b1;
            state <= K_IDLE;
          end else if (write_valid[write_index]) begin
            state <= K_WRITE;
          end else begin
            write_index <= write_index + 1'b1;
          end
        end

        K_WRITE: begin
          if (access.ack) begin
            write_index <= write_index + 1'b1;
            state <= K_NEXT;
          end
        end

        default: state <= K_IDLE;
      endcase
    end
  end

endmodule

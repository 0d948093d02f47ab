// Route update trie walk

module fhd_rupd_walk
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          start,
    input  family_e                                       family,
    input  logic    [        VRF_W-1:0]                   vrf,
    input  logic    [   TRIE_KEY_W-1:0]                   key,
    input  logic    [     LENGTH_W-1:0]                   length,
    output logic                                          done,
    output logic                                          acc_req,
    output logic    [       BANK_W-1:0]                   acc_bank,
    output logic    [ BLOCK_ADDR_W-1:0]                   acc_addr,
    input  logic                                          acc_ack,
    input  logic                                          acc_rvalid,
    input  logic    [       WORD_W-1:0]                   acc_rdata,
    output logic    [      LEVEL_W-1:0]                   prefix_level,
    output logic                                          long_prefix,
    output logic                                          slash48,
    output logic    [  INT_INDEX_W-1:0]                   int_index,
    output logic                                          root_found,
    output logic    [      LEVEL_W-1:0]                   level,
    output logic    [  NODE_ADDR_W-1:0]                   node_addr,
    output logic    [ CHILD_BASE_W-1:0]                   child_base,
    output logic    [RESULT_BASE_W-1:0]                   result_base,
    output logic    [      COUNT_W-1:0]                   ext_total,
    output logic    [      COUNT_W-1:0]                   ext_below,
    output logic                                          skip_stop,
    output logic                                          bad_row,
    output logic    [      LEVEL_W-1:0]                   split_level,
    output skip_t                                         skip_fields,
    output logic                                          above_valid,
    output logic    [      LEVEL_W-1:0]                   above_level,
    output logic    [  NODE_ADDR_W-1:0]                   above_addr,
    output skip_t                                         above_fields,
    output logic                                          survivor_valid,
    output logic    [      LEVEL_W-1:0]                   survivor_level,
    output logic    [  NODE_ADDR_W-1:0]                   survivor_addr,
    output logic    [ CHILD_BASE_W-1:0]                   survivor_child_base,
    output logic    [      COUNT_W-1:0]                   survivor_total,
    output logic    [      COUNT_W-1:0]                   survivor_rank,
    output logic                                          survivor_bare,
    output logic                                          survivor_above_valid,
    output logic    [      LEVEL_W-1:0]                   survivor_above_level,
    output logic    [  NODE_ADDR_W-1:0]                   survivor_above_addr,
    output skip_t                                         survivor_above_fields,
    output logic                                          reached,
    output logic                                          present,
    output logic    [      COUNT_W-1:0]                   results_total,
    output logic    [      COUNT_W-1:0]                   result_rank,
    output logic                                          node_empties,
    output node7_t                                        node_set,
    output node7_t                                        node_cleared,
    output node7_t                                        survivor_cleared,
    output logic    [        POOLS-1:0]                   empty_unlink_mask,
    output logic    [        POOLS-1:0][BLOCK_ADDR_W-1:0] empty_unlink_base,
    output logic    [        POOLS-1:0][     CLASS_W-1:0] empty_unlink_class
);

  typedef enum logic [2:0] {
    W_IDLE,
    W_PREP,
    W_ROOT_READ,
    W_ROOT_WAIT,
    W_NODE_READ,
    W_NODE_WAIT,
    W_NODE_COUNT,
    W_NODE_STEP
  } state_e;

  localparam int unsigned SLASH48_LENGTH = STRIDE * (SLASH48_LEVEL + 1);

  state_e                                     state;
  logic   [    LEVEL_W-1:0]                   prep_level;
  logic                                       prep_slash48;
  logic   [            2:0]                   prep_relative;
  logic   [EXT_INDEX_W-1:0]                   prep_chunk;
  logic   [EXT_INDEX_W-1:0]                   level_chunk;
  root_t                                      root_word;
  logic                                       last_level;
  node7_t                                     node;
  node7_t                                     survivor_node;
  logic   [    COUNT_W-1:0]                   int_total;
  logic   [    COUNT_W-1:0]                   int_below;
  logic   [    COUNT_W-1:0]                   slash48_total;
  logic   [    COUNT_W-1:0]                   slash48_below;
  logic                                       int_present;
  logic                                       ext_present;
  logic                                       slash48_present;
  logic                                       node_skip;
  skip_t                                      row_fields;
  logic   [ SKIP_KEY_W-1:0]                   window;
  logic   [    LEVEL_W-1:0]                   prefix_offset;
  logic                                       split_found;
  logic   [    LEVEL_W-1:0]                   split_offset;
  logic                                       split_hit;
  logic                                       levels_bad;
  logic   [    LEVEL_W-1:0]                   split_at;
  logic   [     LEVELS-1:0]                   row_block_valid;
  logic   [     LEVELS-1:0][BLOCK_ADDR_W-1:0] row_block_base;
  logic   [     LEVELS-1:0][     CLASS_W-1:0] row_block_class;

  // Locate the prefix inside its node. An IPv6 /48 lives in the /48 bitmap of its level-7 node.
  always_comb begin
    prep_slash48 = (family == FAMILY_V6) && (length == LENGTH_W'(SLASH48_LENGTH));
    prep_level = prep_slash48 ? LEVEL_W'(SLASH48_LEVEL) : level_of(length);
    prep_relative = 3'(length - LENGTH_W'(STRIDE) * LENGTH_W'(level_of(length)));
    prep_chunk = chunk_of(key, prep_level);
    level_chunk = chunk_of(key, level);
    root_word = ROOT_W'(acc_rdata);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefix_level <= '0;
      long_prefix <= 1'b0;
      slash48 <= 1'b0;
      last_level <= 1'b0;
      int_index <= '0;
    end else if (state == W_PREP) begin
      prefix_level <= prep_level;
      long_prefix  <= (length == LENGTH_W'(MAX_V6_LENGTH));
      slash48      <= prep_slash48;
      last_level   <= (prep_level == LEVEL_W'(LEVELS - 1));
      if (length == LENGTH_W'(MAX_V6_LENGTH) || prep_slash48) begin
        int_index <= '0;
      end else begin
        int_index <= INT_INDEX_W'((7'd1 << prep_relative) - 7'd1)
            + INT_INDEX_W'({1'b0, prep_chunk} >> (3'(STRIDE) - prep_relative));
      end
    end
  end

  assign child_base = node.node.child_base;
  assign result_base = node.node.result_base;
  assign survivor_child_base = survivor_node.node.child_base;

  // Count bitmap bits around the key's position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_present <= 1'b0;
      ext_present <= 1'b0;
      slash48_present <= 1'b0;
    end else if (state == W_NODE_COUNT) begin
      int_total <= popcount({1'b0, node.node.int_bitmap});
      int_below <= popcount(
          {1'b0, node.node.int_bitmap & ((INT_BITMAP_W'(1'b1) << int_index) - INT_BITMAP_W'(1'b1))}
      );
      ext_total <= popcount(node.node.ext_bitmap);
      ext_below <= popcount(
          node.node.ext_bitmap & ((EXT_BITMAP_W'(1'b1) << level_chunk) - EXT_BITMAP_W'(1'b1))
      );
      slash48_total <= popcount(node.slash48_bitmap);
      slash48_below <= popcount(
          node.slash48_bitmap & ((SLASH48_BITMAP_W'(1'b1) << level_chunk) - SLASH48_BITMAP_W'(1'b1))
      );
      int_present <= node.node.int_bitmap[int_index];
      ext_present <= node.node.ext_bitmap[level_chunk];
      slash48_present <= node.slash48_bitmap[level_chunk];
    end
  end

  // Find where the key leaves a skip row, or where the prefix ends inside its chain
  assign row_fields = skip_t'(node.node);
  assign window = key_window(key, level);
  assign prefix_offset = prefix_level - level;

  always_comb begin
    split_found  = 1'b0;
    split_offset = '0;
    for (int unsigned index = 0; index < SKIP_MAX_LEVELS; index++) begin
      if (!split_found && LEVEL_W'(index) < row_fields.levels
          && (LEVEL_W'(index) == prefix_offset
          || window[SKIP_KEY_W-1-STRIDE*index-:STRIDE]
          != row_fields.key[SKIP_KEY_W-1-STRIDE*index-:STRIDE])) begin
        split_found  = 1'b1;
        split_offset = LEVEL_W'(index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_hit  <= 1'b0;
      split_at   <= '0;
      levels_bad <= 1'b0;
    end else if (state == W_NODE_COUNT) begin
      split_hit  <= node_skip && split_found;
      split_at   <= level + split_offset;
      levels_bad <= !skip_levels_ok(32'(level), row_fields.levels);
    end
  end

  assign split_level = split_at;
  assign skip_fields = row_fields;

  assign acc_bank = (state == W_ROOT_READ || state == W_ROOT_WAIT) ? BANK_W'(BANK_ROOT)
      : BANK_W'(level);
  assign acc_req = (state == W_ROOT_READ) || (state == W_NODE_READ);

  always_comb begin
    acc_addr = BLOCK_ADDR_W'(node_addr);
    if (state == W_ROOT_READ) begin
      acc_addr = BLOCK_ADDR_W'({family, vrf});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= W_IDLE;
      done <= 1'b0;
      level <= '0;
      root_found <= 1'b0;
      survivor_valid <= 1'b0;
      survivor_level <= '0;
      skip_stop <= 1'b0;
      bad_row <= 1'b0;
      above_valid <= 1'b0;
      survivor_above_valid <= 1'b0;
      row_block_valid <= '0;
      node_skip <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        W_IDLE: begin
          if (start) begin
            level <= '0;
            root_found <= 1'b0;
            survivor_valid <= 1'b0;
            skip_stop <= 1'b0;
            bad_row <= 1'b0;
            above_valid <= 1'b0;
            survivor_above_valid <= 1'b0;
            row_block_valid <= '0;
            state <= W_PREP;
          end
        end

        W_PREP: begin
          state <= W_ROOT_READ;
        end

        // Read the VRF root
        W_ROOT_READ: begin
          if (acc_ack) begin
            state <= W_ROOT_WAIT;
          end
        end

        W_ROOT_WAIT: begin
          if (acc_rvalid) begin
            root_found <= root_word.valid;
            node_addr <= NODE_ADDR_W'(root_word.ptr);
            row_block_valid[0] <= 1'b1;
            row_block_base[0] <= BLOCK_ADDR_W'(root_word.ptr);
            row_block_class[0] <= '0;
            if (root_word.valid) begin
              state <= W_NODE_READ;
            end else begin
              done  <= 1'b1;
              state <= W_IDLE;
            end
          end
        end

        W_NODE_READ: begin
          if (acc_ack) begin
            state <= W_NODE_WAIT;
          end
        end

        // Only level-7 rows carry the /48 bitmap
        W_NODE_WAIT: begin
          if (acc_rvalid) begin
            node.node <= acc_rdata[NODE_FIELDS_W-1:0];
            node.skip <= 1'b0;
            node_skip <= acc_rdata[ROW_TYPE_BIT];
            node.slash48_bitmap <= (level == LEVEL_W'(SLASH48_LEVEL))
                ? acc_rdata[NODE7_W-1-:SLASH48_BITMAP_W] : '0;
            state <= W_NODE_COUNT;
          end
        end

        W_NODE_COUNT: begin
          state <= W_NODE_STEP;
        end

        // Pass a matching skip row to its target, or stop where the key leaves it. A skip row
        // at level 0 or 10, or whose chain would pass level 10, is never followed, so no bank
        // index goes past the last level.
        W_NODE_STEP: begin
          if (node_skip) begin
            if (levels_bad) begin
              bad_row <= 1'b1;
              done <= 1'b1;
              state <= W_IDLE;
            end else if (split_hit) begin
              skip_stop <= 1'b1;
              done <= 1'b1;
              state <= W_IDLE;
            end else begin
              above_valid <= 1'b1;
              above_level <= level;
              above_addr <= node_addr;
              above_fields <= row_fields;
              level <= level + LEVEL_W'(row_fields.levels);
              node_addr <= row_fields.target;
              row_block_valid[level+LEVEL_W'(row_fields.levels)] <= 1'b1;
              row_block_base[level+LEVEL_W'(row_fields.levels)] <= BLOCK_ADDR_W'(row_fields.target);
              row_block_class[level+LEVEL_W'(row_fields.levels)] <= '0;
              state <= W_NODE_READ;
            end
          end else if (level != prefix_level && ext_present) begin
            // Keep the deepest node that survives losing this child
            if (int_total != '0 || ext_total != COUNT_W'(1'b1) || slash48_total != '0) begin
              survivor_valid <= 1'b1;
              survivor_level <= level;
              survivor_addr <= node_addr;
              survivor_node <= node;
              survivor_total <= ext_total;
              survivor_rank <= ext_below;
              survivor_above_valid <= above_valid;
              survivor_above_level <= above_level;
              survivor_above_addr <= above_addr;
              survivor_above_fields <= above_fields;
            end
            above_valid <= 1'b0;
            row_block_valid[level+1'b1] <= 1'b1;
            row_block_base[level+1'b1] <= BLOCK_ADDR_W'(node.node.child_base);
            row_block_class[level+1'b1] <= class_of(ext_total);
            level <= level + 1'b1;
            node_addr <= node.node.child_base + NODE_ADDR_W'(ext_below);
            state <= W_NODE_READ;
          end else begin
            done  <= 1'b1;
            state <= W_IDLE;
          end
        end

        default: state <= W_IDLE;
      endcase
    end
  end

  // Size up the prefix in the node where the walk stopped. Results are stored internal first,
  // then /48 at level 7 and /66 at level 10, each in bitmap order.
  always_comb begin
    reached = (level == prefix_level) && !skip_stop;
    present = int_present;
    result_rank = int_below;
    if (long_prefix) begin
      present = ext_present;
      result_rank = int_total + ext_below;
    end else if (slash48) begin
      present = slash48_present;
      result_rank = int_total + slash48_below;
    end
    results_total = int_total + slash48_total + (last_level ? ext_total : '0);
    node_empties = (int_total + ext_total + slash48_total) == COUNT_W'(1'b1);
    node_set = node;
    node_cleared = node;
    if (!reached || long_prefix) begin
      node_set.node.ext_bitmap[level_chunk] = 1'b1;
      node_cleared.node.ext_bitmap[level_chunk] = 1'b0;
    end else if (slash48) begin
      node_set.slash48_bitmap[level_chunk] = 1'b1;
      node_cleared.slash48_bitmap[level_chunk] = 1'b0;
    end else begin
      node_set.node.int_bitmap[int_index] = 1'b1;
      node_cleared.node.int_bitmap[int_index] = 1'b0;
    end
    survivor_bare = (survivor_node.node.int_bitmap == '0) && (survivor_node.slash48_bitmap == '0);
    survivor_cleared = survivor_node;
    survivor_cleared.node.ext_bitmap[chunk_of(key, survivor_level)] = 1'b0;
  end

  // Blocks unlinked when the node empties: its result, and every block on the path below the
  // surviving ancestor, which starts with that ancestor's child array, or every block of the
  // VRF when none survives
  always_comb begin
    empty_unlink_mask = POOLS'(1'b1) << POOL_RESULT;
    empty_unlink_base = '0;
    empty_unlink_class = '0;
    empty_unlink_base[POOL_RESULT] = node.node.result_base;
    for (int unsigned pool = 0; pool < LEVELS; pool++) begin
      if (row_block_valid[pool] && (!survivor_valid || LEVEL_W'(pool) > survivor_level)) begin
        empty_unlink_mask[pool]  = 1'b1;
        empty_unlink_base[pool]  = row_block_base[pool];
        empty_unlink_class[pool] = row_block_class[pool];
      end
    end
  end

endmodule

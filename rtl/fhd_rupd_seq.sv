// Route update sequencer

module fhd_rupd_seq
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
           fhd_cmd_if.engine         cmd,
           fhd_rupd_block_if.seq     blocks,
           fhd_rupd_access_if.engine walk_access,
           fhd_rupd_access_if.engine skip_access,
    output access_owner_e            owner,

    // Bank requests
    output logic [       BANKS-1:0] own_req,
    output logic [       BANKS-1:0] own_we,
    output logic [BLOCK_ADDR_W-1:0] own_addr  [BANKS],
    output logic [      WORD_W-1:0] own_wdata [BANKS],
    input  logic [       BANKS-1:0] own_ack,
    input  logic [       BANKS-1:0] own_rvalid,
    input  logic [      WORD_W-1:0] bank_rdata[BANKS],

    // Walk
    output logic                                          walk_start,
    output family_e                                       family,
    output logic    [        VRF_W-1:0]                   vrf,
    output logic    [   TRIE_KEY_W-1:0]                   key,
    output logic    [     LENGTH_W-1:0]                   length,
    output logic    [   NEXT_HOP_W-1:0]                   next_hop,
    input  logic                                          walk_done,
    input  logic    [      LEVEL_W-1:0]                   prefix_level,
    input  logic                                          long_prefix,
    input  logic                                          slash48,
    input  logic    [  INT_INDEX_W-1:0]                   int_index,
    input  logic                                          root_found,
    input  logic    [      LEVEL_W-1:0]                   level,
    input  logic    [  NODE_ADDR_W-1:0]                   node_addr,
    input  logic    [ CHILD_BASE_W-1:0]                   child_base,
    input  logic    [RESULT_BASE_W-1:0]                   result_base,
    input  logic    [      COUNT_W-1:0]                   ext_total,
    input  logic    [      COUNT_W-1:0]                   ext_below,
    input  logic                                          skip_stop,
    input  logic                                          bad_row,
    input  logic                                          survivor_valid,
    input  logic    [      LEVEL_W-1:0]                   survivor_level,
    input  logic    [  NODE_ADDR_W-1:0]                   survivor_addr,
    input  logic    [ CHILD_BASE_W-1:0]                   survivor_child_base,
    input  logic    [      COUNT_W-1:0]                   survivor_total,
    input  logic    [      COUNT_W-1:0]                   survivor_rank,
    input  logic                                          survivor_bare,
    input  logic                                          reached,
    input  logic                                          present,
    input  logic    [      COUNT_W-1:0]                   results_total,
    input  logic    [      COUNT_W-1:0]                   result_rank,
    input  logic                                          node_empties,
    input  node7_t                                        node_set,
    input  node7_t                                        node_cleared,
    input  node7_t                                        survivor_cleared,
    input  logic    [        POOLS-1:0]                   empty_unlink_mask,
    input  logic    [        POOLS-1:0][BLOCK_ADDR_W-1:0] empty_unlink_base,
    input  logic    [        POOLS-1:0][     CLASS_W-1:0] empty_unlink_class,

    // Skip row split and merge
    output skip_mode_e                                     skip_mode,
    output logic                                           skip_read_go,
    output logic                                           skip_write_go,
    output logic                                           skip_cancel,
    input  logic                                           skip_read_done,
    input  logic                                           skip_write_done,
    input  logic                                           skip_bad_row,
    input  logic       [      POOLS-1:0]                   skip_need_mask,
    input  logic       [     POOL_W-1:0]                   skip_wide_pool,
    input  logic       [    CLASS_W-1:0]                   skip_wide_class,
    input  logic       [      POOLS-1:0]                   skip_unlink_mask,
    input  logic       [      POOLS-1:0][BLOCK_ADDR_W-1:0] skip_unlink_base,
    input  logic       [      POOLS-1:0][     CLASS_W-1:0] skip_unlink_class,
    input  logic       [    LEVEL_W-1:0]                   skip_publish_level,
    input  logic       [NODE_ADDR_W-1:0]                   skip_publish_addr,
    input  node7_t                                         skip_publish_word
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

  state_e  state;
  status_e status;
  opcode_e opcode;

  fhd_rupd_access_if copy_access ();
  fhd_rupd_access_if write ();

  // Fresh path rows
  logic   [       POOLS-1:0]                   fresh_pending;
  logic   [      WORD_W-1:0]                   fresh_word     [POOLS];

  // Blocks
  logic                                        branch;
  logic   [     LEVEL_W-1:0]                   first_level;
  logic   [       POOLS-1:0]                   need_mask;
  logic   [       POOLS-1:0]                   unlink_mask;
  logic   [       POOLS-1:0][BLOCK_ADDR_W-1:0] unlink_base;
  logic   [       POOLS-1:0][     CLASS_W-1:0] unlink_class;
  logic   [       POOLS-1:0][BLOCK_ADDR_W-1:0] block_base;

  // Copy
  logic                                        copy_start;
  logic                                        copy_done;
  logic                                        copy_remove;
  logic   [      POOL_W-1:0]                   copy_pool;
  logic   [     CLASS_W-1:0]                   copy_class;
  logic   [BLOCK_ADDR_W-1:0]                   copy_src;
  logic   [BLOCK_ADDR_W-1:0]                   copy_dst;
  logic   [     COUNT_W-1:0]                   copy_count;
  logic   [     COUNT_W-1:0]                   copy_rank;

  // Publishing write
  logic                                        publish_root;
  logic                                        publish_valid;
  logic                                        publish_child;
  logic                                        publish_result;
  logic   [     LEVEL_W-1:0]                   publish_level;
  logic   [ NODE_ADDR_W-1:0]                   publish_addr;
  node7_t                                      publish_node;
  node7_t                                      publish_word;
  logic                                        write_valid;
  logic   [      BANK_W-1:0]                   write_bank;
  logic   [BLOCK_ADDR_W-1:0]                   write_addr;
  logic   [      WORD_W-1:0]                   write_wdata;

  // Capture a command. None starts while a pool has more than DUE_LIMIT releases due and not
  // done, because a take could wait behind all of them.
  assign cmd.ready = (state == S_IDLE) && blocks.start_room;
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

  // Hand the plan to the block keeper
  assign blocks.start = cmd.valid && cmd.ready;
  assign blocks.delete_command = (opcode == OP_ROUTE_DELETE);
  assign blocks.need_mask = need_mask;
  assign blocks.copy_pool = copy_pool;
  assign blocks.copy_class = copy_class;
  assign blocks.unlink_mask = unlink_mask;
  assign blocks.unlink_base = unlink_base;
  assign blocks.unlink_class = unlink_class;
  assign blocks.publish = cmd.publish;
  assign block_base = blocks.block_base;

  always_comb begin
    case (state)
      S_CHECK:  blocks.phase = PHASE_CHECK;
      S_ALLOC:  blocks.phase = PHASE_TAKE;
      S_UNLINK: blocks.phase = PHASE_UNLINK;
      default:  blocks.phase = PHASE_NONE;
    endcase
  end

  // Give the bank access to the step in hand
  always_comb begin
    case (state)
      S_WALK: owner = OWNER_WALK;
      S_COPY: owner = OWNER_COPY;
      S_SKIP_READ, S_SKIP_WRITE: owner = OWNER_SKIP;
      S_PUBLISH: owner = OWNER_PUBLISH;
      default: owner = OWNER_NONE;
    endcase
  end

  // Write the fresh path rows once their blocks are taken
  fhd_rupd_fresh u_fresh (
      .clk(clk),
      .rst_n(rst_n),
      .key(key),
      .next_hop(next_hop),
      .prefix_level(prefix_level),
      .long_prefix(long_prefix),
      .slash48(slash48),
      .int_index(int_index),
      .first_level(first_level),
      .block_base(block_base),
      .load((state == S_ALLOC) && !blocks.busy),
      .load_mask(branch ? need_mask & ~(POOLS'(1'b1) << first_level) : '0),
      .written(own_ack[POOLS-1:0]),
      .pending(fresh_pending),
      .word(fresh_word)
  );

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

  // Skip row work
  assign skip_read_go  = (state == S_SKIP_READ);
  assign skip_write_go = (state == S_SKIP_WRITE);
  assign skip_cancel   = (state == S_DONE);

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

  assign write.req   = write_valid;
  assign write.we    = 1'b1;
  assign write.bank  = write_bank;
  assign write.addr  = write_addr;
  assign write.wdata = write_wdata;

  // Route every access of the command to its bank
  fhd_rupd_bus u_bus (
      .owner(owner),
      .walk(walk_access),
      .copy(copy_access),
      .skip(skip_access),
      .publish(write),
      .fresh_pending(fresh_pending),
      .fresh_addr(block_base),
      .fresh_word(fresh_word),
      .own_req(own_req),
      .own_we(own_we),
      .own_addr(own_addr),
      .own_wdata(own_wdata),
      .own_ack(own_ack),
      .own_rvalid(own_rvalid),
      .bank_rdata(bank_rdata)
  );

  // Outcome
  assign cmd.publish = (state == S_PUBLISH) && write.ack;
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
      unlink_mask <= '0;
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
      if (write_valid && write.ack) begin
        write_valid <= 1'b0;
      end

      case (state)
        S_IDLE: begin
          if (cmd.valid && cmd.ready) begin
            need_mask <= '0;
            unlink_mask <= '0;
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
          if (blocks.refused) begin
            status <= ST_NO_SPACE;
            state  <= S_DONE;
          end else if (!blocks.busy) begin
            state <= S_ALLOC;
          end
        end

        // Take every block before anything is written. Checked pools and deletes, which may draw
        // on the reserve, are always granted.
        S_ALLOC: begin
          if (!blocks.busy) begin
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
          if (write.ack) begin
            state <= S_UNLINK;
          end else if (cmd.fence_open && blocks.defer_room) begin
            write_valid <= 1'b1;
          end
        end

        S_UNLINK: begin
          if (!blocks.busy) begin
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

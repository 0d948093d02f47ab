// Node pool allocator with merging free blocks

module fhd_alloc_node
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
#(
    parameter int unsigned POOL = 1,
    parameter int unsigned ROWS = LEVEL_ROWS[1],
    parameter int unsigned QUEUE_DEPTH = fhd_alloc_pkg::DEFER_DEPTH,
    localparam int unsigned LISTS = pool_classes(POOL),
    localparam int unsigned RESERVE_CLASSES = reserve_fit_classes(POOL, ROWS),
    localparam int unsigned QUEUE_INDEX_W = $clog2(QUEUE_DEPTH)
) (
    input logic                  clk,
    input logic                  rst_n,
          fhd_alloc_pool_if.pool link
);

  localparam int unsigned POOL_ADDR_W = node_addr_w(ROWS);
  localparam int unsigned LIST_W = $clog2(LISTS);
  localparam int unsigned BUMP_LIMIT = ROWS - reserve_fit_words(POOL, ROWS);
  localparam int unsigned TABLE_WORDS = 128;

  // Where a take finds its block
  typedef enum logic [2:0] {
    SOURCE_OWN,
    SOURCE_BUMP,
    SOURCE_ABOVE,
    SOURCE_RESERVE,
    SOURCE_NONE
  } source_e;

  typedef logic [POOL_ADDR_W-1:0] addr_t;
  typedef logic [TABLE_WORDS-1:0][LIST_W-1:0] list_table_t;

  // List of a free block of each size below TABLE_WORDS: the largest class within it
  function automatic list_table_t list_table();
    list_table = '0;
    for (int unsigned words = 0; words < TABLE_WORDS; words++) begin
      list_table[words] = LIST_W'(list_of(words, LISTS));
    end
  endfunction

  localparam list_table_t LIST_OF_WORDS = list_table();

  node_state_e                   state;
  source_e                       source;
  logic                          read_sent;
  logic                          access_done;

  // Lists, bump pointer and reserve
  logic                          head_read_valid;
  addr_t                         head_read_addr;
  logic                          head_write;
  logic                          head_write_valid;
  addr_t                         head_write_addr;
  addr_t                         bump;
  logic        [      LISTS-1:0] reserve_valid;
  addr_t                         reserve_read_addr;
  addr_t                         grant_addr;

  // Operation in hand. The span is the block taken or released, the part a split's remainder
  // or a neighbour being unlinked, and the push block the free block being built and listed.
  addr_t                         span_base;
  addr_t                         span_size;
  addr_t                         part_size;
  addr_t                         push_base;
  addr_t                         push_size;
  logic        [     LIST_W-1:0] list;
  logic        [     LIST_W-1:0] list_next;
  addr_t                         list_source;
  logic        [     LIST_W-1:0] source_list;
  logic        [    CLASS_W-1:0] refill_index;
  addr_t                         refill_size;
  logic                          unlink_upper;
  addr_t                         unlink_base;
  logic                          unlink_prev_valid;
  addr_t                         unlink_prev;
  logic                          unlink_next_valid;
  addr_t                         unlink_next;
  addr_t                         neighbour_size;
  logic                          neighbour_link_valid;
  addr_t                         neighbour_link;
  logic        [    CLASS_W-1:0] init_class;
  logic                          init_last;
  logic                          op_free;
  logic                          release_busy;
  addr_t                         free_count;

  // Decisions
  logic        [    CLASS_W-1:0] lookup_class;
  addr_t                         lookup_size;
  addr_t                         request_size;
  logic        [  POOL_ADDR_W:0] bump_next;
  logic                          bump_fits;
  logic                          own_hit;
  logic                          above_hit;
  logic        [     LIST_W-1:0] above_list;
  logic                          reserve_hit;
  logic                          grantable;
  logic                          reserve_draw;
  logic                          reserve_refill;
  logic                          carve;

  // Word read back, and the sums of the word access module
  logic                          read_is_tag;
  addr_t                         read_size;
  logic                          read_prev_valid;
  addr_t                         read_prev;
  logic                          read_next_valid;
  addr_t                         read_next;
  addr_t                         access_addr;
  addr_t                         end_sum;
  addr_t                         size_sum;
  logic                          release_at_top;
  logic                          release_above_bump;
  logic                          unlink_is_head;

  // Deferred queue
  defer_t                        defer_entry;
  logic                          defer_push;
  logic                          defer_pop;
  defer_t                        defer_head;
  logic                          defer_due;
  logic        [QUEUE_INDEX_W:0] due_count;
  logic                          defer_pending;
  logic                          due_step;
  defer_t                        due_entry;
  // Node pools do not wait for a block of the request's class, because released blocks merge
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          class_pending;
  /* verilator lint_on UNUSEDSIGNAL */
  addr_t                         free_gain;
  addr_t                         free_spend;

  function automatic logic [LIST_W-1:0] list_index(input addr_t words);
    if (32'(words) >= TABLE_WORDS) begin
      return LIST_W'(LISTS - 1);
    end
    return LIST_OF_WORDS[words[$clog2(TABLE_WORDS)-1:0]];
  endfunction

  function automatic addr_t words_of(input logic [CLASS_W-1:0] index);
    return addr_t'(class_size(index));
  endfunction

  // Queue deferred blocks in any state
  assign defer_entry = '{
          base: link.base,
          size_class: link.size_class,
          refill: link.refill,
          refill_class: link.refill_class
      };
  assign defer_push = link.req && (link.op == BLOCK_DEFER) && !link.defer_full;
  assign defer_pop = (state == NODE_IDLE) && !link.hold && defer_due;

  fhd_alloc_defer #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .BASE_W(POOL_ADDR_W),
      .CLASS_QUERY(1'b0)
  ) u_defer (
      .clk(clk),
      .rst_n(rst_n),
      .now(link.now),
      .release_stamp(link.release_stamp),
      .push(defer_push),
      .push_entry(defer_entry),
      .pop(defer_pop),
      .head(defer_head),
      .head_due(defer_due),
      .due_count(due_count),
      .full(link.defer_full),
      .pending(defer_pending),
      .due_step(due_step),
      .due_entry(due_entry),
      .query_class(link.size_class),
      .class_pending(class_pending)
  );

  // Room gate: releases due and not done, counting the one in progress
  assign link.start_ok = (state != NODE_INIT) && (32'(due_count) + 32'(release_busy) <= DUE_LIMIT);

  // Share one class size lookup between a release and a request, because only one of them is
  // decoded in any cycle
  assign lookup_class  = defer_pop ? defer_head.size_class : link.size_class;
  assign lookup_size   = words_of(lookup_class);
  assign refill_size   = words_of(refill_index);

  // Choose the source of a take: own list, bump region, a larger list, the reserve. This is the
  // allocation policy, and nothing else decides it.
  always_comb begin
    request_size = lookup_size;
    bump_next = (POOL_ADDR_W + 1)'(bump) + (POOL_ADDR_W + 1)'(request_size);
    bump_fits = bump_next <= (POOL_ADDR_W + 1)'(BUMP_LIMIT);
    grantable = own_hit || bump_fits || above_hit || reserve_hit;
    if (own_hit) begin
      source = SOURCE_OWN;
    end else if (bump_fits) begin
      source = SOURCE_BUMP;
    end else if (above_hit) begin
      source = SOURCE_ABOVE;
    end else if (reserve_hit) begin
      source = SOURCE_RESERVE;
    end else begin
      source = SOURCE_NONE;
    end
  end

  // Find the list of a block once, when its size is known: a split's tail, a merged block, or a
  // neighbour whose tag was just read
  assign list_source = (state == NODE_RESPOND) ? part_size : (state == NODE_MERGED) ? push_size
      : read_size;
  assign source_list = list_index(list_source);

  // Choose the list in hand for the next cycle, because the register file answers a cycle after
  // its address. A reserve draw reads its class's row.
  always_comb begin
    list_next = list;
    case (state)
      NODE_IDLE: begin
        if (!defer_pop && link.req && link.op == BLOCK_TAKE && source != SOURCE_NONE
            && source != SOURCE_BUMP) begin
          list_next = (source == SOURCE_ABOVE) ? above_list : LIST_W'(link.size_class);
        end
      end
      NODE_RESPOND: begin
        if (!op_free && part_size != '0) begin
          list_next = source_list;
        end
      end
      NODE_BELOW: begin
        if (!release_above_bump && access_done && read_is_tag) begin
          list_next = source_list;
        end
      end
      NODE_ABOVE: begin
        if (end_sum != bump && !release_at_top && access_done && read_is_tag) begin
          list_next = source_list;
        end
      end
      NODE_MERGED: list_next = source_list;
      default: list_next = list;
    endcase
  end

  always_ff @(posedge clk) begin
    list <= list_next;
  end

  // Carve each reserve block's address into the register file while its first word is cleared
  assign carve = (state == NODE_INIT) && !init_last;

  fhd_alloc_node_lists #(
      .POOL(POOL),
      .ROWS(ROWS)
  ) u_lists (
      .clk(clk),
      .rst_n(rst_n),
      .size_class(link.size_class),
      .use_reserve(link.use_reserve),
      .own_hit(own_hit),
      .above_hit(above_hit),
      .above_list(above_list),
      .reserve_hit(reserve_hit),
      .list(list),
      .list_next(list_next),
      .head_read_valid(head_read_valid),
      .head_read_addr(head_read_addr),
      .reserve_read_addr(reserve_read_addr),
      .head_write(head_write),
      .head_write_valid(head_write_valid),
      .head_write_addr(head_write_addr),
      .carve(carve),
      .carve_class(init_class),
      .carve_base(access_addr),
      .reserve_draw(reserve_draw),
      .reserve_refill(reserve_refill),
      .refill_class(refill_index),
      .refill_base(span_base),
      .reserve_valid(reserve_valid)
  );

  // One write port on the list heads: a pop, an unlinked head, a push
  always_comb begin
    head_write = 1'b0;
    head_write_valid = 1'b1;
    head_write_addr = push_base;
    case (state)
      NODE_POP: begin
        head_write = access_done;
        head_write_valid = read_next_valid;
        head_write_addr = read_next;
      end
      NODE_UNLINK: begin
        head_write = unlink_is_head;
        head_write_valid = unlink_next_valid;
        head_write_addr = unlink_next;
      end
      NODE_PUSH_FIRST: head_write = access_done && (push_size == addr_t'(1));
      NODE_PUSH_LAST: head_write = access_done;
      default: head_write = 1'b0;
    endcase
  end

  // A lower neighbour's base is already the push block's, and an upper one starts at the span's
  // end
  assign unlink_base = unlink_upper ? end_sum : push_base;

  fhd_alloc_node_word #(
      .POOL(POOL),
      .ROWS(ROWS)
  ) u_word (
      .state(state),
      .read_sent(read_sent),
      .init_class(init_class),
      .init_last(init_last),
      .bump(bump),
      .span_base(span_base),
      .span_size(span_size),
      .refill_size(refill_size),
      .part_size(part_size),
      .push_base(push_base),
      .push_size(push_size),
      .unlink_base(unlink_base),
      .unlink_prev_valid(unlink_prev_valid),
      .unlink_prev(unlink_prev),
      .unlink_next_valid(unlink_next_valid),
      .unlink_next(unlink_next),
      .neighbour_size(neighbour_size),
      .neighbour_link_valid(neighbour_link_valid),
      .neighbour_link(neighbour_link),
      .head_read_valid(head_read_valid),
      .head_read_addr(head_read_addr),
      .mem_req(link.mem_req),
      .mem_we(link.mem_we),
      .mem_addr(link.mem_addr),
      .mem_wdata(link.mem_wdata),
      .mem_rdata(link.mem_rdata),
      .read_is_tag(read_is_tag),
      .read_size(read_size),
      .read_prev_valid(read_prev_valid),
      .read_prev(read_prev),
      .read_next_valid(read_next_valid),
      .read_next(read_next),
      .access_addr(access_addr),
      .end_sum(end_sum),
      .size_sum(size_sum),
      .release_at_top(release_at_top),
      .release_above_bump(release_above_bump),
      .unlink_is_head(unlink_is_head)
  );

  assign access_done = link.mem_we ? (link.mem_req && link.mem_ack) : (read_sent && link.mem_rvalid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_sent <= 1'b0;
    end else if (link.mem_req && !link.mem_we && link.mem_ack) begin
      read_sent <= 1'b1;
    end else if (link.mem_rvalid) begin
      read_sent <= 1'b0;
    end
  end

  assign link.ack = (state == NODE_RESPOND) || defer_push;
  // A granted take hands out the span, or a reserve block read from the register file
  assign grant_addr = link.from_reserve ? reserve_read_addr : link.granted ? span_base : '0;
  assign link.grant_base = BLOCK_ADDR_W'(grant_addr);

  // Count a released block as free from its release cycle, and a returned one at once
  always_comb begin
    free_gain  = '0;
    free_spend = '0;
    if (due_step) begin
      free_gain = words_of(due_entry.size_class) -
          (due_entry.refill ? words_of(due_entry.refill_class) : '0);
    end
    if (state == NODE_IDLE && !defer_pop && link.req && link.op == BLOCK_FREE) begin
      free_gain = free_gain + lookup_size;
    end
    if (state == NODE_IDLE && !defer_pop && link.req && link.op == BLOCK_TAKE
        && source == SOURCE_BUMP) begin
      free_spend = request_size;
    end
    if (state == NODE_POP && access_done) begin
      free_spend = span_size;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count <= addr_t'(BUMP_LIMIT);
    end else begin
      free_count <= free_count + free_gain - free_spend;
    end
  end

  assign link.free_words = POOL_FREE_W'(free_count);

  // Delete reserve: drawn by a take, refilled by the head of a marked block
  assign reserve_draw = (state == NODE_IDLE) && !defer_pop && link.req && (link.op == BLOCK_TAKE)
      && (source == SOURCE_RESERVE);
  assign reserve_refill = (state == NODE_REFILL_DONE);

  // Keep the links of a neighbour's head word, and of a list neighbour the link that the
  // rewrite keeps
  always_ff @(posedge clk) begin
    if ((state == NODE_BELOW || state == NODE_BELOW_HEAD || state == NODE_ABOVE) && access_done) begin
      unlink_prev_valid <= read_prev_valid;
      unlink_prev <= read_prev;
      unlink_next_valid <= read_next_valid;
      unlink_next <= read_next;
    end
    if ((state == NODE_UNLINK_PREV_READ || state == NODE_UNLINK_NEXT_READ || state == NODE_PUSH_OLD_READ)
        && access_done) begin
      neighbour_size <= read_size;
      if (state == NODE_UNLINK_PREV_READ) begin
        neighbour_link_valid <= read_prev_valid;
        neighbour_link <= read_prev;
      end else begin
        neighbour_link_valid <= read_next_valid;
        neighbour_link <= read_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= NODE_INIT;
      init_class <= '0;
      init_last <= 1'b0;
      bump <= '0;
      link.granted <= 1'b0;
      link.from_reserve <= 1'b0;
      op_free <= 1'b0;
      release_busy <= 1'b0;
      unlink_upper <= 1'b0;
    end else begin
      case (state)
        // Clear the end words of every reserve block, which hold whatever the memory held. Only
        // class 0 is one word long.
        NODE_INIT: begin
          if (RESERVE_CLASSES == 0) begin
            state <= NODE_IDLE;
          end else if (link.mem_ack) begin
            if (!init_last && init_class != '0) begin
              init_last <= 1'b1;
            end else begin
              init_last  <= 1'b0;
              init_class <= init_class + 1'b1;
              if (32'(init_class) + 1 >= RESERVE_CLASSES) begin
                state <= NODE_IDLE;
              end
            end
          end
        end

        NODE_IDLE: begin
          op_free <= 1'b0;
          release_busy <= 1'b0;
          unlink_upper <= 1'b0;
          if (defer_pop) begin
            release_busy <= 1'b1;
            span_base <= addr_t'(defer_head.base);
            span_size <= lookup_size;
            push_base <= addr_t'(defer_head.base);
            push_size <= lookup_size;
            refill_index <= defer_head.refill_class;
            state <= defer_head.refill ? NODE_REFILL_FIRST : NODE_BELOW;
            if (!defer_head.refill && defer_head.base == '0) begin
              state <= NODE_ABOVE;
            end
          end else if (link.req && link.op == BLOCK_FREE) begin
            op_free <= 1'b1;
            span_base <= addr_t'(link.base);
            span_size <= lookup_size;
            push_base <= addr_t'(link.base);
            push_size <= lookup_size;
            state <= (link.base == '0) ? NODE_ABOVE : NODE_BELOW;
          end else if (link.req && (link.op == BLOCK_TAKE || link.op == BLOCK_CHECK)) begin
            span_size <= request_size;
            link.from_reserve <= 1'b0;
            part_size <= '0;
            if (link.op == BLOCK_CHECK) begin
              if (grantable || !defer_pending) begin
                link.granted <= grantable;
                state <= NODE_RESPOND;
              end
            end else begin
              case (source)
                SOURCE_OWN, SOURCE_ABOVE: begin
                  state <= NODE_POP;
                end
                SOURCE_BUMP: begin
                  link.granted <= 1'b1;
                  span_base <= bump;
                  bump <= addr_t'(bump_next);
                  state <= NODE_CLEAR_FIRST;
                end
                SOURCE_RESERVE: begin
                  link.granted <= 1'b1;
                  link.from_reserve <= 1'b1;
                  state <= NODE_RESPOND;
                end
                default: begin
                  // Wait for the pool's queued releases before refusing
                  if (!defer_pending) begin
                    link.granted <= 1'b0;
                    state <= NODE_RESPOND;
                  end
                end
              endcase
            end
          end
        end

        // Pop the list head and keep what the request leaves of it
        NODE_POP: begin
          if (access_done) begin
            link.granted <= 1'b1;
            span_base <= head_read_addr;
            part_size <= size_sum;
            state <= NODE_CLEAR_FIRST;
          end
        end

        NODE_CLEAR_FIRST: begin
          if (access_done) begin
            state <= (span_size == addr_t'(1)) ? NODE_RESPOND : NODE_CLEAR_LAST;
          end
        end

        NODE_CLEAR_LAST: begin
          if (access_done) begin
            state <= NODE_RESPOND;
          end
        end

        // The remainder of a split stays one free block
        NODE_RESPOND: begin
          if (op_free) begin
            state <= NODE_IDLE;
          end else if (part_size != '0) begin
            push_base <= end_sum;
            push_size <= part_size;
            state <= NODE_PUSH_OLD_READ;
          end else begin
            state <= NODE_IDLE;
          end
        end

        // The head of a marked block refills the reserve, and the rest is released
        NODE_REFILL_FIRST: begin
          if (access_done) begin
            state <= (refill_size == addr_t'(1)) ? NODE_REFILL_DONE : NODE_REFILL_LAST;
          end
        end

        NODE_REFILL_LAST: begin
          if (access_done) begin
            state <= NODE_REFILL_DONE;
          end
        end

        // The rest lies above a reserve block, so it has no free neighbour below
        NODE_REFILL_DONE: begin
          span_base <= end_sum;
          span_size <= size_sum;
          push_base <= end_sum;
          push_size <= size_sum;
          state <= (span_size == refill_size) ? NODE_IDLE : NODE_ABOVE;
        end

        // A marker in the word below ends a free block, whose size gives its first word
        NODE_BELOW: begin
          if (release_above_bump) begin
            state <= NODE_ABOVE;
          end else if (access_done) begin
            if (read_is_tag) begin
              push_base <= size_sum;
              part_size <= read_size;
              unlink_upper <= 1'b0;
              state <= (read_size == addr_t'(1)) ? NODE_UNLINK : NODE_BELOW_HEAD;
            end else begin
              state <= NODE_ABOVE;
            end
          end
        end

        NODE_BELOW_HEAD: begin
          if (access_done) begin
            state <= NODE_UNLINK;
          end
        end

        // A block that ends at the bump pointer returns to the bump region
        NODE_ABOVE: begin
          if (end_sum == bump) begin
            bump  <= push_base;
            state <= op_free ? NODE_RESPOND : NODE_IDLE;
          end else if (release_at_top) begin
            state <= NODE_MERGED;
          end else if (access_done) begin
            if (read_is_tag) begin
              part_size <= read_size;
              unlink_upper <= 1'b1;
              state <= NODE_UNLINK;
            end else begin
              state <= NODE_MERGED;
            end
          end
        end

        // Unlink a free neighbour. A list head keeps a stale back link, which is never read
        // while it is the head, so popping a head needs no write.
        NODE_UNLINK: begin
          if (unlink_is_head) begin
            state <= unlink_upper ? NODE_MERGED : NODE_ABOVE;
          end else begin
            state <= NODE_UNLINK_PREV_READ;
          end
          push_size <= size_sum;
        end

        NODE_UNLINK_PREV_READ: begin
          if (access_done) begin
            state <= NODE_UNLINK_PREV_WRITE;
          end
        end

        NODE_UNLINK_PREV_WRITE: begin
          if (access_done) begin
            if (unlink_next_valid) begin
              state <= NODE_UNLINK_NEXT_READ;
            end else begin
              state <= unlink_upper ? NODE_MERGED : NODE_ABOVE;
            end
          end
        end

        NODE_UNLINK_NEXT_READ: begin
          if (access_done) begin
            state <= NODE_UNLINK_NEXT_WRITE;
          end
        end

        NODE_UNLINK_NEXT_WRITE: begin
          if (access_done) begin
            state <= unlink_upper ? NODE_MERGED : NODE_ABOVE;
          end
        end

        NODE_MERGED: begin
          state <= NODE_PUSH_OLD_READ;
        end

        // Push a free block on the list of its size
        NODE_PUSH_OLD_READ: begin
          if (!head_read_valid) begin
            state <= NODE_PUSH_FIRST;
          end else if (access_done) begin
            state <= NODE_PUSH_OLD_WRITE;
          end
        end

        NODE_PUSH_OLD_WRITE: begin
          if (access_done) begin
            state <= NODE_PUSH_FIRST;
          end
        end

        NODE_PUSH_FIRST: begin
          if (access_done) begin
            if (push_size == addr_t'(1)) begin
              state <= op_free ? NODE_RESPOND : NODE_IDLE;
            end else begin
              state <= NODE_PUSH_LAST;
            end
          end
        end

        NODE_PUSH_LAST: begin
          if (access_done) begin
            state <= op_free ? NODE_RESPOND : NODE_IDLE;
          end
        end

        default: state <= NODE_IDLE;
      endcase
    end
  end

endmodule

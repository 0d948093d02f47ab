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
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         req,
    input  block_op_e                    op,
    input  logic      [     CLASS_W-1:0] size_class,
    input  logic      [BLOCK_ADDR_W-1:0] base,
    input  logic                         use_reserve,
    input  logic                         refill,
    input  logic      [     CLASS_W-1:0] refill_class,
    input  logic                         hold,
    output logic                         ack,
    output logic                         granted,
    output logic                         from_reserve,
    output logic      [BLOCK_ADDR_W-1:0] grant_base,
    input  logic      [     STAMP_W-1:0] now,
    input  logic      [     STAMP_W-1:0] release_stamp,
    output logic                         defer_full,
    output logic                         start_ok,
    output logic                         mem_req,
    output logic                         mem_we,
    output logic      [BLOCK_ADDR_W-1:0] mem_addr,
    output logic      [ALLOC_WORD_W-1:0] mem_wdata,
    input  logic                         mem_ack,
    input  logic                         mem_rvalid,
    input  logic      [ALLOC_WORD_W-1:0] mem_rdata,
    output logic      [ POOL_FREE_W-1:0] free_words
);

  // Addresses and sizes, wide enough for the largest class even in a pool smaller than it
  localparam int unsigned POOL_ADDR_W = $clog2((ROWS + 1 > 128) ? ROWS + 1 : 128);
  localparam int unsigned LIST_W = $clog2(LISTS);
  localparam int unsigned RESERVE_BASE = ROWS - reserve_offset(RESERVE_CLASSES);
  localparam int unsigned BUMP_LIMIT = ROWS - reserve_fit_words(POOL, ROWS);

  typedef enum logic [4:0] {
    S_INIT,
    S_IDLE,
    S_POP,
    S_CLEAR_FIRST,
    S_CLEAR_LAST,
    S_RESPOND,
    S_REFILL_FIRST,
    S_REFILL_LAST,
    S_REFILL_DONE,
    S_BELOW,
    S_BELOW_HEAD,
    S_ABOVE,
    S_UNLINK,
    S_UNLINK_PREV_READ,
    S_UNLINK_PREV_WRITE,
    S_UNLINK_NEXT_READ,
    S_UNLINK_NEXT_WRITE,
    S_MERGED,
    S_PUSH_OLD_READ,
    S_PUSH_OLD_WRITE,
    S_PUSH_FIRST,
    S_PUSH_LAST
  } state_e;

  // Where a take finds its block
  typedef enum logic [2:0] {
    SOURCE_OWN,
    SOURCE_BUMP,
    SOURCE_ABOVE,
    SOURCE_RESERVE,
    SOURCE_NONE
  } source_e;

  state_e                          state;
  source_e                         source;
  logic                            read_sent;
  logic                            access_done;

  // Lists, bump pointer and reserve
  logic   [        LISTS-1:0]      head_valid;
  logic   [       POOL_ADDR_W-1:0]      head_addr     [LISTS];
  logic   [       POOL_ADDR_W-1:0]      bump;
  logic   [        LISTS-1:0]      reserve_valid;
  logic   [       POOL_ADDR_W-1:0]      reserve_addr  [LISTS];

  // Operation in hand
  logic   [       POOL_ADDR_W-1:0]      op_size;
  logic                            op_free;
  logic   [       LIST_W-1:0]      take_list;
  logic   [       POOL_ADDR_W-1:0]      block_base;
  logic   [       POOL_ADDR_W-1:0]      rest_size;
  logic   [      CLASS_W-1:0]      refill_index;
  logic   [       POOL_ADDR_W-1:0]      refill_size;
  logic   [       POOL_ADDR_W-1:0]      release_base;
  logic   [       POOL_ADDR_W-1:0]      release_size;
  logic   [       POOL_ADDR_W-1:0]      merged_base;
  logic   [       POOL_ADDR_W-1:0]      merged_size;
  logic                            unlink_upper;
  logic   [       POOL_ADDR_W-1:0]      unlink_base;
  logic   [       POOL_ADDR_W-1:0]      unlink_size;
  // The size of a neighbour is kept apart, and the pad bits are never read
  /* verilator lint_off UNUSEDSIGNAL */
  free_tag_t                       unlink_tag;
  free_tag_t                       neighbour_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [       POOL_ADDR_W-1:0]      push_base;
  logic   [       POOL_ADDR_W-1:0]      push_size;
  logic   [      CLASS_W-1:0]      init_class;
  logic                            init_last;

  // Decisions
  logic   [       POOL_ADDR_W-1:0]      request_size;
  logic   [       POOL_ADDR_W:0]        bump_next;
  logic                            bump_fits;
  logic                            own_hit;
  logic   [        LISTS-1:0]      above_mask;
  logic   [       LIST_W-1:0]      above_list;
  logic                            reserve_hit;
  logic                            grantable;
  logic   [       LIST_W-1:0]      push_list;
  logic   [       LIST_W-1:0]      unlink_list;
  logic   [  POOL_ADDR_W-1:0]      list_source;
  logic   [       LIST_W-1:0]      source_list;
  logic   [       LIST_W-1:0]      head_index;
  logic                            head_read_valid;
  logic   [  POOL_ADDR_W-1:0]      head_read_addr;
  logic                            head_write;
  logic   [       LIST_W-1:0]      head_write_list;
  logic                            head_write_valid;
  logic   [  POOL_ADDR_W-1:0]      head_write_addr;
  logic   [      CLASS_W-1:0]      lookup_class;
  logic   [  POOL_ADDR_W-1:0]      lookup_size;
  logic   [      CLASS_W-1:0]      reserve_index;
  logic   [  POOL_ADDR_W-1:0]      reserve_read_addr;
  logic   [  POOL_ADDR_W-1:0]      free_count;
  logic                            unlink_is_head;
  free_tag_t                       read_tag;
  logic                            read_is_tag;
  logic   [       POOL_ADDR_W-1:0]      release_end;
  logic                                 release_at_top;
  logic                                 release_above_bump;
  logic   [       POOL_ADDR_W-1:0]      init_size;

  // Deferred queue
  defer_t                          defer_entry;
  logic                            defer_push;
  logic                            defer_pop;
  defer_t                          defer_head;
  logic                            defer_due;
  logic   [  QUEUE_INDEX_W:0]      due_count;
  logic                            defer_pending;
  logic                            due_step;
  defer_t                          due_entry;
  logic                            release_busy;
  // Node pools do not wait for a block of the request's class, because released blocks merge
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            class_pending;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [  POOL_ADDR_W-1:0]      access_addr;
  logic   [  POOL_ADDR_W-1:0]      free_gain;
  logic   [  POOL_ADDR_W-1:0]      free_spend;

  function automatic logic [LIST_W-1:0] list_index(input logic [POOL_ADDR_W-1:0] words);
    list_index = '0;
    for (int unsigned list = 0; list < LISTS; list++) begin
      if (32'(words) >= CLASS_SIZE[list]) begin
        list_index = LIST_W'(list);
      end
    end
  endfunction

  function automatic logic [POOL_ADDR_W-1:0] words_of(input logic [CLASS_W-1:0] index);
    return POOL_ADDR_W'(class_size(index));
  endfunction

  // Queue deferred blocks in any state
  assign defer_entry = '{
          base: base,
          size_class: size_class,
          refill: refill,
          refill_class: refill_class
      };
  assign defer_push = req && (op == BLOCK_DEFER) && !defer_full;
  assign defer_pop = (state == S_IDLE) && !hold && defer_due;

  fhd_alloc_defer #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_defer (
      .clk(clk),
      .rst_n(rst_n),
      .now(now),
      .release_stamp(release_stamp),
      .push(defer_push),
      .push_entry(defer_entry),
      .pop(defer_pop),
      .head(defer_head),
      .head_due(defer_due),
      .due_count(due_count),
      .full(defer_full),
      .pending(defer_pending),
      .due_step(due_step),
      .due_entry(due_entry),
      .query_class(size_class),
      .class_pending(class_pending)
  );

  // Room gate: releases due and not done, counting the one in progress
  assign start_ok = (state != S_INIT) && (32'(due_count) + 32'(release_busy) <= DUE_LIMIT);

  // Share one class size lookup between a release, the reserve carving and a request, because
  // only one of them is decoded in any cycle
  assign lookup_class = (state == S_INIT) ? init_class : defer_pop ? defer_head.size_class
      : size_class;
  assign lookup_size = words_of(lookup_class);
  assign init_size = lookup_size;

  // Choose the source of a take: own list, bump region, a larger list, the reserve. This is the
  // allocation policy, and nothing else decides it.
  always_comb begin
    request_size = lookup_size;
    own_hit = head_valid[size_class];
    bump_next = (POOL_ADDR_W + 1)'(bump) + (POOL_ADDR_W + 1)'(request_size);
    bump_fits = bump_next <= (POOL_ADDR_W + 1)'(BUMP_LIMIT);
    above_mask = '0;
    for (int unsigned list = 0; list < LISTS; list++) begin
      above_mask[list] = head_valid[list] && (CLASS_W'(list) > size_class);
    end
    above_list = '0;
    for (int unsigned list = LISTS; list > 0; list--) begin
      if (above_mask[list-1]) begin
        above_list = LIST_W'(list - 1);
      end
    end
    reserve_hit = use_reserve && reserve_valid[size_class];
    grantable = own_hit || bump_fits || (above_mask != '0) || reserve_hit;
    if (own_hit) begin
      source = SOURCE_OWN;
    end else if (bump_fits) begin
      source = SOURCE_BUMP;
    end else if (above_mask != '0) begin
      source = SOURCE_ABOVE;
    end else if (reserve_hit) begin
      source = SOURCE_RESERVE;
    end else begin
      source = SOURCE_NONE;
    end
  end

  // Decode the word read back
  assign read_tag = tag_of(mem_rdata);
  assign read_is_tag = is_tag(mem_rdata);

  // Find the list of a block once, when its size is known: a split's tail, a merged block, or a
  // neighbour whose tag was just read
  assign list_source = (state == S_RESPOND) ? rest_size : (state == S_MERGED) ? merged_size
      : POOL_ADDR_W'(read_tag.size);
  assign source_list = list_index(list_source);

  // One read port on the list heads
  always_comb begin
    case (state)
      S_IDLE: head_index = (source == SOURCE_OWN) ? LIST_W'(size_class) : above_list;
      S_UNLINK: head_index = unlink_list;
      default: head_index = push_list;
    endcase
  end

  assign head_read_valid = head_valid[head_index];
  assign head_read_addr = head_addr[head_index];
  assign unlink_is_head = head_read_valid && (head_read_addr == unlink_base);
  assign release_end = release_base + release_size;

  // Skip the read above a block that ends at the last row. The tiled memory rounds its rows up,
  // so the word past the pool holds power-up contents that can look like a free tag.
  assign release_at_top = (release_end == POOL_ADDR_W'(ROWS));

  // Skip the read below the lowest reserve block once a delete has drawn it, because the word
  // below lies in the bump region while the bump pointer is short of the reserve, and is then
  // never written or holds a stale tag left by a lowering.
  assign release_above_bump = (release_base == POOL_ADDR_W'(BUMP_LIMIT)) && (bump != release_base);

  // One write port on the list heads: a pop, an unlinked head, a push
  always_comb begin
    head_write = 1'b0;
    head_write_list = push_list;
    head_write_valid = 1'b1;
    head_write_addr = push_base;
    case (state)
      S_POP: begin
        head_write = access_done;
        head_write_list = take_list;
        head_write_valid = read_tag.next_valid;
        head_write_addr = POOL_ADDR_W'(read_tag.next);
      end
      S_UNLINK: begin
        head_write = unlink_is_head;
        head_write_list = unlink_list;
        head_write_valid = unlink_tag.next_valid;
        head_write_addr = POOL_ADDR_W'(unlink_tag.next);
      end
      S_PUSH_FIRST: head_write = access_done && (push_size == POOL_ADDR_W'(1));
      S_PUSH_LAST: head_write = access_done;
      default: head_write = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= '0;
    end else if (head_write) begin
      head_valid[head_write_list] <= head_write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (head_write) begin
      head_addr[head_write_list] <= head_write_addr;
    end
  end

  // One read port on the reserve
  assign reserve_index = (state == S_INIT) ? init_class : size_class;
  assign reserve_read_addr = reserve_addr[reserve_index];

  // Tag and link accesses, one at a time
  always_comb begin
    mem_req = 1'b0;
    mem_we = 1'b1;
    access_addr = '0;
    mem_wdata = '0;
    case (state)
      S_INIT: begin
        mem_req  = (RESERVE_CLASSES != 0);
        access_addr = init_last ? reserve_read_addr + init_size - POOL_ADDR_W'(1)
            : reserve_read_addr;
      end
      S_POP: begin
        mem_req  = !read_sent;
        mem_we   = 1'b0;
        access_addr = block_base;
      end
      S_CLEAR_FIRST: begin
        mem_req  = 1'b1;
        access_addr = block_base;
      end
      S_CLEAR_LAST: begin
        mem_req  = 1'b1;
        access_addr = block_base + op_size - POOL_ADDR_W'(1);
      end
      S_REFILL_FIRST: begin
        mem_req  = 1'b1;
        access_addr = release_base;
      end
      S_REFILL_LAST: begin
        mem_req  = 1'b1;
        access_addr = release_base + refill_size - POOL_ADDR_W'(1);
      end
      S_BELOW: begin
        mem_req  = !read_sent && !release_above_bump;
        mem_we   = 1'b0;
        access_addr = release_base - POOL_ADDR_W'(1);
      end
      S_BELOW_HEAD: begin
        mem_req  = !read_sent;
        mem_we   = 1'b0;
        access_addr = unlink_base;
      end
      S_ABOVE: begin
        mem_req  = !read_sent && (release_end != bump) && !release_at_top;
        mem_we   = 1'b0;
        access_addr = release_end;
      end
      S_UNLINK_PREV_READ: begin
        mem_req  = !read_sent;
        mem_we   = 1'b0;
        access_addr = POOL_ADDR_W'(unlink_tag.prev);
      end
      S_UNLINK_PREV_WRITE: begin
        mem_req = 1'b1;
        access_addr = POOL_ADDR_W'(unlink_tag.prev);
        mem_wdata = tag_word('{
            pad: '0,
            size: neighbour_tag.size,
            prev_valid: neighbour_tag.prev_valid,
            prev: neighbour_tag.prev,
            next_valid: unlink_tag.next_valid,
            next: unlink_tag.next
        });
      end
      S_UNLINK_NEXT_READ: begin
        mem_req  = !read_sent;
        mem_we   = 1'b0;
        access_addr = POOL_ADDR_W'(unlink_tag.next);
      end
      S_UNLINK_NEXT_WRITE: begin
        mem_req = 1'b1;
        access_addr = POOL_ADDR_W'(unlink_tag.next);
        mem_wdata = tag_word('{
            pad: '0,
            size: neighbour_tag.size,
            prev_valid: unlink_tag.prev_valid,
            prev: unlink_tag.prev,
            next_valid: neighbour_tag.next_valid,
            next: neighbour_tag.next
        });
      end
      S_PUSH_OLD_READ: begin
        mem_req  = !read_sent && head_read_valid;
        mem_we   = 1'b0;
        access_addr = head_read_addr;
      end
      S_PUSH_OLD_WRITE: begin
        mem_req = 1'b1;
        access_addr = head_read_addr;
        mem_wdata = tag_word('{
            pad: '0,
            size: neighbour_tag.size,
            prev_valid: 1'b1,
            prev: NODE_ADDR_W'(push_base),
            next_valid: neighbour_tag.next_valid,
            next: neighbour_tag.next
        });
      end
      S_PUSH_FIRST: begin
        mem_req = 1'b1;
        access_addr = push_base;
        mem_wdata = tag_word('{
            pad: '0,
            size: TAG_SIZE_W'(push_size),
            prev_valid: 1'b0,
            prev: '0,
            next_valid: head_read_valid,
            next: NODE_ADDR_W'(head_read_addr)
        });
      end
      S_PUSH_LAST: begin
        mem_req = 1'b1;
        access_addr = push_base + push_size - POOL_ADDR_W'(1);
        mem_wdata = tag_word('{
            pad: '0,
            size: TAG_SIZE_W'(push_size),
            prev_valid: 1'b0,
            prev: '0,
            next_valid: 1'b0,
            next: '0
        });
      end
      default: mem_req = 1'b0;
    endcase
    mem_addr = BLOCK_ADDR_W'(access_addr);
  end

  assign access_done = mem_we ? (mem_req && mem_ack) : (read_sent && mem_rvalid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_sent <= 1'b0;
    end else if (mem_req && !mem_we && mem_ack) begin
      read_sent <= 1'b1;
    end else if (mem_rvalid) begin
      read_sent <= 1'b0;
    end
  end

  assign ack = (state == S_RESPOND) || defer_push;

  // Count a released block as free from its release cycle, and a returned one at once
  always_comb begin
    free_gain = '0;
    free_spend = '0;
    if (due_step) begin
      free_gain = words_of(due_entry.size_class)
          - (due_entry.refill ? words_of(due_entry.refill_class) : '0);
    end
    if (state == S_IDLE && !defer_pop && req && op == BLOCK_FREE) begin
      free_gain = free_gain + lookup_size;
    end
    if (state == S_IDLE && !defer_pop && req && op == BLOCK_TAKE && source == SOURCE_BUMP) begin
      free_spend = request_size;
    end
    if (state == S_POP && access_done) begin
      free_spend = op_size;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count <= POOL_ADDR_W'(BUMP_LIMIT);
    end else begin
      free_count <= free_count + free_gain - free_spend;
    end
  end

  assign free_words = POOL_FREE_W'(free_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_INIT;
      init_class <= '0;
      init_last <= 1'b0;
      bump <= '0;
      granted <= 1'b0;
      from_reserve <= 1'b0;
      op_free <= 1'b0;
      release_busy <= 1'b0;
      unlink_upper <= 1'b0;
      reserve_valid <= LISTS'((LISTS + 1)'((LISTS + 1)'(1) << RESERVE_CLASSES) - 1'b1);
      for (int unsigned index = 0; index < LISTS; index++) begin
        reserve_addr[index] <= POOL_ADDR_W'(RESERVE_BASE + reserve_offset(index));
      end
    end else begin
      case (state)
        // Clear the end words of every reserve block, which hold whatever the memory held
        S_INIT: begin
          if (RESERVE_CLASSES == 0) begin
            state <= S_IDLE;
          end else if (mem_ack) begin
            if (!init_last && init_size != POOL_ADDR_W'(1)) begin
              init_last <= 1'b1;
            end else begin
              init_last <= 1'b0;
              init_class <= init_class + 1'b1;
              if (32'(init_class) + 1 >= RESERVE_CLASSES) begin
                state <= S_IDLE;
              end
            end
          end
        end

        S_IDLE: begin
          op_free <= 1'b0;
          release_busy <= 1'b0;
          unlink_upper <= 1'b0;
          if (defer_pop) begin
            release_busy <= 1'b1;
            release_base <= POOL_ADDR_W'(defer_head.base);
            release_size <= lookup_size;
            refill_index <= defer_head.refill_class;
            refill_size <= words_of(defer_head.refill_class);
            state <= defer_head.refill ? S_REFILL_FIRST : S_BELOW;
            merged_base <= POOL_ADDR_W'(defer_head.base);
            merged_size <= lookup_size;
            if (!defer_head.refill && defer_head.base == '0) begin
              state <= S_ABOVE;
            end
          end else if (req && op == BLOCK_FREE) begin
            op_free <= 1'b1;
            release_base <= POOL_ADDR_W'(base);
            release_size <= lookup_size;
            merged_base <= POOL_ADDR_W'(base);
            merged_size <= lookup_size;
            state <= (base == '0) ? S_ABOVE : S_BELOW;
          end else if (req && (op == BLOCK_TAKE || op == BLOCK_CHECK)) begin
            op_size <= request_size;
            from_reserve <= 1'b0;
            rest_size <= '0;
            if (op == BLOCK_CHECK) begin
              if (grantable || !defer_pending) begin
                granted <= grantable;
                grant_base <= '0;
                state <= S_RESPOND;
              end
            end else begin
              case (source)
                SOURCE_OWN, SOURCE_ABOVE: begin
                  take_list <= head_index;
                  block_base <= head_read_addr;
                  state <= S_POP;
                end
                SOURCE_BUMP: begin
                  granted <= 1'b1;
                  grant_base <= BLOCK_ADDR_W'(bump);
                  block_base <= bump;
                  bump <= POOL_ADDR_W'(bump_next);
                  state <= S_CLEAR_FIRST;
                end
                SOURCE_RESERVE: begin
                  granted <= 1'b1;
                  from_reserve <= 1'b1;
                  grant_base <= BLOCK_ADDR_W'(reserve_read_addr);
                  reserve_valid[size_class] <= 1'b0;
                  state <= S_RESPOND;
                end
                default: begin
                  // Wait for the pool's queued releases before refusing
                  if (!defer_pending) begin
                    granted <= 1'b0;
                    state   <= S_RESPOND;
                  end
                end
              endcase
            end
          end
        end

        // Pop the list head and keep what the request leaves of it
        S_POP: begin
          if (access_done) begin
            granted <= 1'b1;
            grant_base <= BLOCK_ADDR_W'(block_base);
            rest_size <= POOL_ADDR_W'(read_tag.size) - op_size;
            state <= S_CLEAR_FIRST;
          end
        end

        S_CLEAR_FIRST: begin
          if (access_done) begin
            state <= (op_size == POOL_ADDR_W'(1)) ? S_RESPOND : S_CLEAR_LAST;
          end
        end

        S_CLEAR_LAST: begin
          if (access_done) begin
            state <= S_RESPOND;
          end
        end

        // The remainder of a split stays one free block
        S_RESPOND: begin
          if (op_free) begin
            state <= S_IDLE;
          end else if (rest_size != '0) begin
            push_base <= block_base + op_size;
            push_size <= rest_size;
            push_list <= source_list;
            state <= S_PUSH_OLD_READ;
          end else begin
            state <= S_IDLE;
          end
        end

        // The head of a marked block refills the reserve, and the rest is released
        S_REFILL_FIRST: begin
          if (access_done) begin
            state <= (refill_size == POOL_ADDR_W'(1)) ? S_REFILL_DONE : S_REFILL_LAST;
          end
        end

        S_REFILL_LAST: begin
          if (access_done) begin
            state <= S_REFILL_DONE;
          end
        end

        // The rest lies above a reserve block, so it has no free neighbour below
        S_REFILL_DONE: begin
          reserve_valid[refill_index] <= 1'b1;
          reserve_addr[refill_index] <= release_base;
          release_base <= release_base + refill_size;
          release_size <= release_size - refill_size;
          merged_base <= release_base + refill_size;
          merged_size <= release_size - refill_size;
          state <= (release_size == refill_size) ? S_IDLE : S_ABOVE;
        end

        // A marker in the word below ends a free block, whose size gives its first word
        S_BELOW: begin
          if (release_above_bump) begin
            state <= S_ABOVE;
          end else if (access_done) begin
            if (read_is_tag) begin
              unlink_base <= release_base - POOL_ADDR_W'(read_tag.size);
              unlink_size <= POOL_ADDR_W'(read_tag.size);
              unlink_list <= source_list;
              unlink_tag <= read_tag;
              unlink_upper <= 1'b0;
              state <= (read_tag.size == TAG_SIZE_W'(1)) ? S_UNLINK : S_BELOW_HEAD;
            end else begin
              state <= S_ABOVE;
            end
          end
        end

        S_BELOW_HEAD: begin
          if (access_done) begin
            unlink_tag <= read_tag;
            state <= S_UNLINK;
          end
        end

        // A block that ends at the bump pointer returns to the bump region
        S_ABOVE: begin
          if (release_end == bump) begin
            bump <= merged_base;
            state <= op_free ? S_RESPOND : S_IDLE;
          end else if (release_at_top) begin
            state <= S_MERGED;
          end else if (access_done) begin
            if (read_is_tag) begin
              unlink_base <= release_end;
              unlink_size <= POOL_ADDR_W'(read_tag.size);
              unlink_list <= source_list;
              unlink_tag <= read_tag;
              unlink_upper <= 1'b1;
              state <= S_UNLINK;
            end else begin
              state <= S_MERGED;
            end
          end
        end

        // Unlink a free neighbour. A list head keeps a stale back link, which is never read
        // while it is the head, so popping a head needs no write.
        S_UNLINK: begin
          if (unlink_is_head) begin
            state <= unlink_upper ? S_MERGED : S_ABOVE;
          end else begin
            state <= S_UNLINK_PREV_READ;
          end
          if (unlink_upper) begin
            merged_size <= merged_size + unlink_size;
          end else begin
            merged_base <= unlink_base;
            merged_size <= merged_size + unlink_size;
          end
        end

        S_UNLINK_PREV_READ: begin
          if (access_done) begin
            neighbour_tag <= read_tag;
            state <= S_UNLINK_PREV_WRITE;
          end
        end

        S_UNLINK_PREV_WRITE: begin
          if (access_done) begin
            if (unlink_tag.next_valid) begin
              state <= S_UNLINK_NEXT_READ;
            end else begin
              state <= unlink_upper ? S_MERGED : S_ABOVE;
            end
          end
        end

        S_UNLINK_NEXT_READ: begin
          if (access_done) begin
            neighbour_tag <= read_tag;
            state <= S_UNLINK_NEXT_WRITE;
          end
        end

        S_UNLINK_NEXT_WRITE: begin
          if (access_done) begin
            state <= unlink_upper ? S_MERGED : S_ABOVE;
          end
        end

        S_MERGED: begin
          push_base <= merged_base;
          push_size <= merged_size;
          push_list <= source_list;
          state <= S_PUSH_OLD_READ;
        end

        // Push a free block on the list of its size
        S_PUSH_OLD_READ: begin
          if (!head_read_valid) begin
            state <= S_PUSH_FIRST;
          end else if (access_done) begin
            neighbour_tag <= read_tag;
            state <= S_PUSH_OLD_WRITE;
          end
        end

        S_PUSH_OLD_WRITE: begin
          if (access_done) begin
            state <= S_PUSH_FIRST;
          end
        end

        S_PUSH_FIRST: begin
          if (access_done) begin
            if (push_size == POOL_ADDR_W'(1)) begin
              state <= op_free ? S_RESPOND : S_IDLE;
            end else begin
              state <= S_PUSH_LAST;
            end
          end
        end

        S_PUSH_LAST: begin
          if (access_done) begin
            state <= op_free ? S_RESPOND : S_IDLE;
          end
        end

        default: state <= S_IDLE;
      endcase
    end
  end

endmodule

// Root and result pool allocator with class-sized free lists

module fhd_alloc_list
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
#(
    parameter int unsigned POOL = POOL_RESULT,
    parameter int unsigned ROWS = RESULT_ROWS,
    parameter int unsigned QUEUE_DEPTH = fhd_alloc_pkg::DEFER_DEPTH,
    localparam int unsigned CLASSES = pool_classes(POOL),
    localparam int unsigned RESERVE_CLASSES = reserve_fit_classes(POOL, ROWS),
    localparam int unsigned QUEUE_INDEX_W = $clog2(QUEUE_DEPTH),
    localparam int unsigned INDEX_W = (CLASSES > 1) ? $clog2(CLASSES) : 1
) (
    input logic                  clk,
    input logic                  rst_n,
          fhd_alloc_pool_if.pool link
);

  // Addresses and sizes, wide enough for the largest class even in a pool smaller than it
  localparam int unsigned POOL_ADDR_W = $clog2((ROWS + 1 > 256) ? ROWS + 1 : 256);
  localparam int unsigned RESERVE_BASE = ROWS - reserve_offset(RESERVE_CLASSES);
  localparam int unsigned BUMP_LIMIT = ROWS - reserve_fit_words(POOL, ROWS);

  typedef enum logic [2:0] {
    S_IDLE,
    S_POP,
    S_RESPOND,
    S_SPLIT,
    S_PUSH
  } state_e;

  typedef logic [POOL_ADDR_W-1:0] addr_t;
  typedef logic [CLASSES-1:0][POOL_ADDR_W-1:0] reserve_table_t;

  // Reserve blocks carved at reset
  function automatic reserve_table_t reserve_table();
    for (int unsigned index = 0; index < CLASSES; index++) begin
      reserve_table[index] = POOL_ADDR_W'(RESERVE_BASE + reserve_offset(index));
    end
  endfunction

  localparam reserve_table_t RESERVE_CARVED = reserve_table();

  state_e                     state;
  logic                       read_sent;
  logic                       access_done;

  logic   [      CLASSES-1:0] head_valid;
  logic                       head_read_valid;
  addr_t                      head_read_addr;
  logic                       head_write;
  logic                       head_write_valid;
  addr_t                      head_write_addr;
  addr_t                      bump;
  logic   [      CLASSES-1:0] reserve_valid;
  logic   [      CLASSES-1:0] reserve_moved;
  addr_t                      reserve_read_addr;
  logic   [2*POOL_ADDR_W-1:0] row_rdata;
  logic                       row_we;
  logic   [      INDEX_W-1:0] row_waddr;
  logic   [2*POOL_ADDR_W-1:0] row_wmask;
  logic   [      INDEX_W-1:0] list_next;

  // The list in hand: the one a take pops, or the one a block is pushed on
  logic   [      INDEX_W-1:0] list;
  logic   [BLOCK_WORDS_W-1:0] op_size;
  addr_t                      tail_addr;
  logic   [BLOCK_WORDS_W-1:0] tail_words;
  logic   [      CLASS_W-1:0] tail_class;
  addr_t                      push_addr;
  logic                       op_free;
  logic                       release_busy;
  addr_t                      grant_base;
  addr_t                      free_count;

  logic   [      INDEX_W-1:0] class_index;
  logic   [BLOCK_WORDS_W-1:0] request_size;
  logic                       own_hit;
  logic   [    POOL_ADDR_W:0] bump_next;
  logic                       bump_fits;
  logic   [      CLASSES-1:0] above_mask;
  logic   [      INDEX_W-1:0] above_class;
  logic                       reserve_hit;
  logic                       class_wait;
  logic                       grantable;
  logic                       reserve_draw;
  logic                       reserve_refill;
  // Root and result words keep their link in the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  link_t                      read_link;
  /* verilator lint_on UNUSEDSIGNAL */

  defer_t                     defer_entry;
  logic                       defer_push;
  logic                       defer_pop;
  defer_t                     defer_head;
  logic                       defer_due;
  logic   [  QUEUE_INDEX_W:0] due_count;
  logic                       defer_pending;
  logic                       class_pending;
  logic                       due_step;
  defer_t                     due_entry;
  addr_t                      free_gain;
  addr_t                      free_spend;

  // Words of a class of this pool. Level 0 has one class of one word.
  function automatic logic [BLOCK_WORDS_W-1:0] words_of(input logic [CLASS_W-1:0] index);
    return (CLASSES == 1) ? BLOCK_WORDS_W'(1) : class_size(index);
  endfunction

  // Queue deferred blocks in any state
  assign defer_entry = '{
          base: link.base,
          size_class: link.size_class,
          refill: link.refill,
          refill_class: link.refill_class
      };
  assign defer_push = link.req && (link.op == BLOCK_DEFER) && !link.defer_full;
  assign defer_pop = (state == S_IDLE) && !link.hold && defer_due;

  fhd_alloc_defer #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .BASE_W(POOL_ADDR_W),
      .CLASS_QUERY(1'b1),
      .STORE_CLASS(CLASSES > 1)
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

  assign link.start_ok = 32'(due_count) + 32'(release_busy) <= DUE_LIMIT;

  // Choose the source of a take: own list, a block of the class about to be released, the bump
  // region, a larger list, the reserve. Waiting for the released block keeps an insert and
  // delete of one route from taking fresh bump words each time, because its old block is
  // still deferred when the next one allocates. A held pool releases nothing, so it never waits.
  always_comb begin
    class_index = INDEX_W'(link.size_class);
    request_size = words_of(link.size_class);
    own_hit = head_valid[class_index];
    bump_next = (POOL_ADDR_W + 1)'(bump) + (POOL_ADDR_W + 1)'(request_size);
    bump_fits = bump_next <= (POOL_ADDR_W + 1)'(BUMP_LIMIT);
    above_mask = head_valid & (CLASSES'('1) << (32'(link.size_class) + 1));
    above_class = '0;
    for (int unsigned index = CLASSES; index > 0; index--) begin
      if (above_mask[index-1]) begin
        above_class = INDEX_W'(index - 1);
      end
    end
    reserve_hit = link.use_reserve && reserve_valid[class_index];
    class_wait  = !own_hit && class_pending && !link.hold;
    grantable   = own_hit || bump_fits || (above_mask != '0) || reserve_hit;
  end

  assign read_link = link.mem_rdata[LINK_W-1:0];

  // Choose the list in hand for the next cycle, because the register file answers a cycle after
  // its address. A reserve draw reads its class's row.
  always_comb begin
    list_next = list;
    case (state)
      S_IDLE: begin
        if (defer_pop) begin
          if (!defer_head.refill) begin
            list_next = INDEX_W'(defer_head.size_class);
          end
        end else if (link.req && link.op == BLOCK_FREE) begin
          list_next = class_index;
        end else if (link.req && link.op == BLOCK_TAKE) begin
          if (!own_hit && !class_wait && !bump_fits && above_mask != '0) begin
            list_next = above_class;
          end else begin
            list_next = class_index;
          end
        end
      end
      S_SPLIT: begin
        if (tail_words != '0) begin
          list_next = INDEX_W'(tail_class);
        end
      end
      default: list_next = list;
    endcase
  end

  always_ff @(posedge clk) begin
    list <= list_next;
  end

  // Write a list head, or a reserve block at its refill
  assign head_write = (state == S_POP || state == S_PUSH) && access_done;
  assign head_write_valid = (state == S_PUSH) || read_link.valid;
  assign head_write_addr = (state == S_PUSH) ? push_addr : addr_t'(read_link.next);

  assign row_we = head_write || reserve_refill;
  assign row_waddr = reserve_refill ? INDEX_W'(defer_head.refill_class) : list;
  assign row_wmask = reserve_refill ? {{POOL_ADDR_W{1'b1}}, {POOL_ADDR_W{1'b0}}}
      : {{POOL_ADDR_W{1'b0}}, {POOL_ADDR_W{1'b1}}};

  fhd_alloc_regfile #(
      .ROWS (CLASSES),
      .WIDTH(2 * POOL_ADDR_W)
  ) u_rows (
      .clk  (clk),
      .raddr(list_next),
      .rdata(row_rdata),
      .we   (row_we),
      .waddr(row_waddr),
      .wmask(row_wmask),
      .wdata({addr_t'(defer_head.base), head_write_addr})
  );

  assign head_read_valid = head_valid[list];
  assign head_read_addr = row_rdata[POOL_ADDR_W-1:0];

  // A reserve block keeps its carved address until its first refill
  assign reserve_read_addr = reserve_moved[list] ? row_rdata[2*POOL_ADDR_W-1:POOL_ADDR_W]
      : RESERVE_CARVED[list];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= '0;
    end else if (head_write) begin
      head_valid[list] <= head_write_valid;
    end
  end

  // Link words, one access at a time
  always_comb begin
    link.mem_req = 1'b0;
    link.mem_we = 1'b1;
    link.mem_addr = BLOCK_ADDR_W'(push_addr);
    link.mem_wdata = ALLOC_WORD_W'(link_t
'{valid: head_read_valid, next: BLOCK_ADDR_W'(head_read_addr)}
    );
    if (state == S_POP) begin
      link.mem_req  = !read_sent;
      link.mem_we   = 1'b0;
      link.mem_addr = BLOCK_ADDR_W'(head_read_addr);
    end else if (state == S_PUSH) begin
      link.mem_req = 1'b1;
    end
  end

  assign access_done = link.mem_we ? (link.mem_req && link.mem_ack)
      : (read_sent && link.mem_rvalid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_sent <= 1'b0;
    end else if (link.mem_req && !link.mem_we && link.mem_ack) begin
      read_sent <= 1'b1;
    end else if (link.mem_rvalid) begin
      read_sent <= 1'b0;
    end
  end

  assign link.ack = (state == S_RESPOND) || defer_push;
  assign link.grant_base = BLOCK_ADDR_W'(link.from_reserve ? reserve_read_addr : grant_base);

  // Count a released block as free from its release cycle, and a returned one at once
  always_comb begin
    free_gain  = '0;
    free_spend = '0;
    if (due_step) begin
      free_gain = addr_t'(words_of(due_entry.size_class)) -
          (due_entry.refill ? addr_t'(words_of(due_entry.refill_class)) : '0);
    end
    if (state == S_IDLE && !defer_pop && link.req && link.op == BLOCK_FREE) begin
      free_gain = free_gain + addr_t'(request_size);
    end
    if (state == S_IDLE && !defer_pop && link.req && link.op == BLOCK_TAKE && !own_hit
        && !class_wait && bump_fits) begin
      free_spend = addr_t'(request_size);
    end
    if (state == S_POP && access_done) begin
      free_spend = addr_t'(op_size);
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
  assign reserve_draw = (state == S_IDLE) && !defer_pop && link.req && (link.op == BLOCK_TAKE)
      && !own_hit && !class_wait && !bump_fits && (above_mask == '0) && reserve_hit;
  assign reserve_refill = (RESERVE_CLASSES != 0) && defer_pop && defer_head.refill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_valid <= CLASSES'((CLASSES + 1)'((CLASSES + 1)'(1) << RESERVE_CLASSES) - 1'b1);
      reserve_moved <= '0;
    end else if (reserve_refill) begin
      reserve_valid[INDEX_W'(defer_head.refill_class)] <= 1'b1;
      reserve_moved[INDEX_W'(defer_head.refill_class)] <= 1'b1;
    end else if (reserve_draw) begin
      reserve_valid[class_index] <= 1'b0;
    end
  end

  // Largest class that fits the tail still to be returned
  assign tail_class = class_within(tail_words);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      bump <= '0;
      link.granted <= 1'b0;
      link.from_reserve <= 1'b0;
      op_free <= 1'b0;
      release_busy <= 1'b0;
      tail_words <= '0;
    end else begin
      case (state)
        S_IDLE: begin
          op_free <= 1'b0;
          release_busy <= 1'b0;
          if (defer_pop) begin
            // The head of a marked block refills the reserve, and the tail goes to the lists
            release_busy <= 1'b1;
            if (defer_head.refill) begin
              tail_addr <= addr_t'(defer_head.base) + addr_t'(words_of(defer_head.refill_class));
              tail_words <= words_of(defer_head.size_class) - words_of(defer_head.refill_class);
              state <= S_SPLIT;
            end else begin
              push_addr <= addr_t'(defer_head.base);
              tail_words <= '0;
              state <= S_PUSH;
            end
          end else if (link.req && link.op == BLOCK_FREE) begin
            op_free <= 1'b1;
            push_addr <= addr_t'(link.base);
            tail_words <= '0;
            state <= S_PUSH;
          end else if (link.req && (link.op == BLOCK_TAKE || link.op == BLOCK_CHECK)) begin
            op_size <= request_size;
            link.from_reserve <= 1'b0;
            tail_words <= '0;
            if (link.op == BLOCK_CHECK) begin
              if (!class_wait && (grantable || !defer_pending)) begin
                link.granted <= grantable;
                grant_base <= '0;
                state <= S_RESPOND;
              end
            end else if (own_hit) begin
              state <= S_POP;
            end else if (class_wait) begin
              state <= S_IDLE;
            end else if (bump_fits) begin
              link.granted <= 1'b1;
              grant_base <= bump;
              bump <= addr_t'(bump_next);
              state <= S_RESPOND;
            end else if (above_mask != '0) begin
              state <= S_POP;
            end else if (reserve_hit) begin
              link.granted <= 1'b1;
              link.from_reserve <= 1'b1;
              state <= S_RESPOND;
            end else if (!defer_pending) begin
              link.granted <= 1'b0;
              state <= S_RESPOND;
            end
          end
        end

        // Hand out the head of the popped block and keep the tail for splitting
        S_POP: begin
          if (access_done) begin
            link.granted <= 1'b1;
            grant_base <= head_read_addr;
            tail_addr <= head_read_addr + addr_t'(op_size);
            tail_words <= (CLASSES == 1) ? '0 : words_of(CLASS_W'(list)) - op_size;
            state <= S_RESPOND;
          end
        end

        S_RESPOND: begin
          state <= (tail_words != '0) ? S_SPLIT : S_IDLE;
        end

        // Return the tail in class-sized pieces, largest first
        S_SPLIT: begin
          if (tail_words == '0) begin
            state <= op_free ? S_RESPOND : S_IDLE;
          end else begin
            push_addr <= tail_addr;
            tail_addr <= tail_addr + addr_t'(words_of(tail_class));
            tail_words <= tail_words - words_of(tail_class);
            state <= S_PUSH;
          end
        end

        S_PUSH: begin
          if (access_done) begin
            state <= (tail_words != '0) ? S_SPLIT : (op_free ? S_RESPOND : S_IDLE);
          end
        end

        default: state <= S_IDLE;
      endcase
    end
  end

endmodule

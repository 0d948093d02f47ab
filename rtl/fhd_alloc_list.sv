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
    // Root and result words keep their link in the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [ALLOC_WORD_W-1:0] mem_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [ POOL_FREE_W-1:0] free_words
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

  state_e                             state;
  logic                               read_sent;
  logic                               access_done;

  logic   [      CLASSES-1:0]         head_valid;
  logic   [       POOL_ADDR_W-1:0]         head_addr     [CLASSES];
  logic   [       POOL_ADDR_W-1:0]         bump;
  logic   [      CLASSES-1:0]         reserve_valid;
  logic   [       POOL_ADDR_W-1:0]         reserve_addr  [CLASSES];

  logic   [      INDEX_W-1:0]         take_class;
  logic   [BLOCK_WORDS_W-1:0]         op_size;
  logic   [       POOL_ADDR_W-1:0]         block_base;
  logic   [       POOL_ADDR_W-1:0]         tail_addr;
  logic   [BLOCK_WORDS_W-1:0]         tail_words;
  logic   [       POOL_ADDR_W-1:0]         push_addr;
  logic   [      INDEX_W-1:0]         push_class;
  logic                               op_free;
  logic                               release_busy;

  logic   [      INDEX_W-1:0]         class_index;
  logic   [BLOCK_WORDS_W-1:0]         request_size;
  logic                               own_hit;
  logic   [       POOL_ADDR_W:0]           bump_next;
  logic                               bump_fits;
  logic   [      CLASSES-1:0]         above_mask;
  logic   [      INDEX_W-1:0]         above_class;
  logic                               reserve_hit;
  logic                               class_wait;
  logic                               grantable;
  link_t                              read_link;

  defer_t                             defer_entry;
  logic                               defer_push;
  logic                               defer_pop;
  defer_t                             defer_head;
  logic                               defer_due;
  logic   [  QUEUE_INDEX_W:0]         due_count;
  logic                               defer_pending;
  logic                               class_pending;
  logic                               due_step;
  defer_t                             due_entry;
  logic   [  POOL_FREE_W-1:0]         free_gain;
  logic   [  POOL_FREE_W-1:0]         free_spend;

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

  assign start_ok = 32'(due_count) + 32'(release_busy) <= DUE_LIMIT;

  // Choose the source of a take: own list, a block of the class about to be released, the bump
  // region, a larger list, the reserve. Waiting for the released block keeps an insert and
  // delete of one route from taking fresh bump words each time, because its old block is
  // still deferred when the next one allocates. A held pool releases nothing, so it never waits.
  always_comb begin
    class_index = INDEX_W'(size_class);
    request_size = class_size(size_class);
    own_hit = head_valid[class_index];
    bump_next = (POOL_ADDR_W + 1)'(bump) + (POOL_ADDR_W + 1)'(request_size);
    bump_fits = bump_next <= (POOL_ADDR_W + 1)'(BUMP_LIMIT);
    above_mask = '0;
    for (int unsigned index = 0; index < CLASSES; index++) begin
      above_mask[index] = head_valid[index] && (CLASS_W'(index) > size_class);
    end
    above_class = '0;
    for (int unsigned index = CLASSES; index > 0; index--) begin
      if (above_mask[index-1]) begin
        above_class = INDEX_W'(index - 1);
      end
    end
    reserve_hit = use_reserve && reserve_valid[class_index];
    class_wait = !own_hit && class_pending && !hold;
    grantable = own_hit || bump_fits || (above_mask != '0) || reserve_hit;
  end

  assign read_link = mem_rdata[LINK_W-1:0];

  // Link words, one access at a time
  always_comb begin
    mem_req = 1'b0;
    mem_we = 1'b1;
    mem_addr = BLOCK_ADDR_W'(push_addr);
    mem_wdata = ALLOC_WORD_W'(link_t'{valid: head_valid[push_class], next: BLOCK_ADDR_W'(
        head_addr[push_class]
    )});
    if (state == S_POP) begin
      mem_req  = !read_sent;
      mem_we   = 1'b0;
      mem_addr = BLOCK_ADDR_W'(block_base);
    end else if (state == S_PUSH) begin
      mem_req = 1'b1;
    end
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
    free_gain  = '0;
    free_spend = '0;
    if (due_step) begin
      free_gain = POOL_FREE_W'(class_size(due_entry.size_class))
          - (due_entry.refill ? POOL_FREE_W'(class_size(due_entry.refill_class)) : '0);
    end
    if (state == S_IDLE && !defer_pop && req && op == BLOCK_FREE) begin
      free_gain = free_gain + POOL_FREE_W'(class_size(size_class));
    end
    if (state == S_IDLE && !defer_pop && req && op == BLOCK_TAKE && !own_hit && !class_wait
        && bump_fits) begin
      free_spend = POOL_FREE_W'(request_size);
    end
    if (state == S_POP && access_done) begin
      free_spend = POOL_FREE_W'(op_size);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_words <= POOL_FREE_W'(BUMP_LIMIT);
    end else begin
      free_words <= free_words + free_gain - free_spend;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      head_valid <= '0;
      bump <= '0;
      granted <= 1'b0;
      from_reserve <= 1'b0;
      op_free <= 1'b0;
      release_busy <= 1'b0;
      tail_words <= '0;
      reserve_valid <= CLASSES'((CLASSES + 1)'((CLASSES + 1)'(1) << RESERVE_CLASSES) - 1'b1);
      for (int unsigned index = 0; index < CLASSES; index++) begin
        reserve_addr[index] <= POOL_ADDR_W'(RESERVE_BASE + reserve_offset(index));
      end
    end else begin
      case (state)
        S_IDLE: begin
          op_free <= 1'b0;
          release_busy <= 1'b0;
          if (defer_pop) begin
            // The head of a marked block refills the reserve, and the tail goes to the lists
            release_busy <= 1'b1;
            if (defer_head.refill) begin
              reserve_valid[INDEX_W'(defer_head.refill_class)] <= 1'b1;
              reserve_addr[INDEX_W'(defer_head.refill_class)] <= POOL_ADDR_W'(defer_head.base);
              tail_addr <= POOL_ADDR_W'(defer_head.base) + POOL_ADDR_W'(class_size(defer_head.refill_class));
              tail_words <= class_size(defer_head.size_class)
                  - class_size(defer_head.refill_class);
              state <= S_SPLIT;
            end else begin
              push_addr <= POOL_ADDR_W'(defer_head.base);
              push_class <= INDEX_W'(defer_head.size_class);
              tail_words <= '0;
              state <= S_PUSH;
            end
          end else if (req && op == BLOCK_FREE) begin
            op_free <= 1'b1;
            push_addr <= POOL_ADDR_W'(base);
            push_class <= class_index;
            tail_words <= '0;
            state <= S_PUSH;
          end else if (req && (op == BLOCK_TAKE || op == BLOCK_CHECK)) begin
            op_size <= request_size;
            from_reserve <= 1'b0;
            tail_words <= '0;
            if (op == BLOCK_CHECK) begin
              if (!class_wait && (grantable || !defer_pending)) begin
                granted <= grantable;
                grant_base <= '0;
                state <= S_RESPOND;
              end
            end else if (own_hit) begin
              take_class <= class_index;
              block_base <= head_addr[class_index];
              state <= S_POP;
            end else if (class_wait) begin
              state <= S_IDLE;
            end else if (bump_fits) begin
              granted <= 1'b1;
              grant_base <= BLOCK_ADDR_W'(bump);
              bump <= POOL_ADDR_W'(bump_next);
              state <= S_RESPOND;
            end else if (above_mask != '0) begin
              take_class <= above_class;
              block_base <= head_addr[above_class];
              state <= S_POP;
            end else if (reserve_hit) begin
              granted <= 1'b1;
              from_reserve <= 1'b1;
              grant_base <= BLOCK_ADDR_W'(reserve_addr[class_index]);
              reserve_valid[class_index] <= 1'b0;
              state <= S_RESPOND;
            end else if (!defer_pending) begin
              granted <= 1'b0;
              state   <= S_RESPOND;
            end
          end
        end

        // Hand out the head of the popped block and keep the tail for splitting
        S_POP: begin
          if (access_done) begin
            head_valid[take_class] <= read_link.valid;
            head_addr[take_class] <= POOL_ADDR_W'(read_link.next);
            granted <= 1'b1;
            grant_base <= BLOCK_ADDR_W'(block_base);
            tail_addr <= block_base + POOL_ADDR_W'(op_size);
            tail_words <= class_size(CLASS_W'(take_class)) - op_size;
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
            push_class <= INDEX_W'(class_within(tail_words));
            tail_addr <= tail_addr + POOL_ADDR_W'(class_size(class_within(tail_words)));
            tail_words <= tail_words - class_size(class_within(tail_words));
            state <= S_PUSH;
          end
        end

        S_PUSH: begin
          if (access_done) begin
            head_valid[push_class] <= 1'b1;
            head_addr[push_class] <= push_addr;
            state <= (tail_words != '0) ? S_SPLIT : (op_free ? S_RESPOND : S_IDLE);
          end
        end

        default: state <= S_IDLE;
      endcase
    end
  end

endmodule

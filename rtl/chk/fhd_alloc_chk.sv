// Allocator pool checker

module fhd_alloc_chk
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
#(
    parameter int unsigned POOL = 1,
    parameter int unsigned ROWS = 512,
    parameter int unsigned CLASSES = 1,
    parameter bit MERGING = 1'b1,
    parameter int unsigned WORD_ADDR_W = 10,
    localparam int unsigned RESERVE_CLASSES = reserve_fit_classes(POOL, ROWS)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         req,
    input block_op_e                    op,
    input logic      [     CLASS_W-1:0] size_class,
    input logic      [BLOCK_ADDR_W-1:0] base,
    input logic                         refill,
    input logic      [     CLASS_W-1:0] refill_class,
    input logic                         hold,
    input logic                         ack,
    input logic                         granted,
    input logic                         from_reserve,
    input logic      [BLOCK_ADDR_W-1:0] grant_base,
    input logic                         defer_push,
    input logic                         defer_pop,
    input logic                         defer_full,
    input logic                         due_step,
    input defer_t                       due_entry,
    input logic                         idle,
    input logic                         ready,
    input logic      [ POOL_FREE_W-1:0] free_words,
    input logic      [     CLASSES-1:0] reserve_valid,
    input logic                         reserve_write,
    input logic      [     CLASS_W-1:0] reserve_write_class,
    input logic      [ WORD_ADDR_W-1:0] reserve_write_base,
    input logic                         mem_req,
    input logic                         mem_we,
    input logic      [BLOCK_ADDR_W-1:0] mem_addr,
    input logic      [ALLOC_WORD_W-1:0] mem_wdata,
    input logic                         mem_ack
);

  localparam int unsigned COUNT_W = 24;
  localparam int unsigned INDEX_W = (CLASSES > 1) ? $clog2(CLASSES) : 1;

  typedef enum logic [1:0] {
    WORD_FREE,
    WORD_TAKEN,
    WORD_DEFERRED,
    WORD_RESERVE
  } word_e;

  logic                take_done;
  logic                free_done;
  logic                freeing;
  logic  [COUNT_W-1:0] request_words;
  logic  [COUNT_W-1:0] due_words;
  logic  [COUNT_W-1:0] due_refill_words;
  logic  [COUNT_W-1:0] taken;
  logic  [COUNT_W-1:0] deferred;
  logic  [COUNT_W-1:0] refilling;
  logic  [COUNT_W-1:0] reserved;
  logic                balanced;
  logic                grant_clash;
  logic                defer_clash;
  logic                grant_marked;
  logic                tag_clash;
  logic                refill_marked;
  logic  [CLASSES-1:0] reserve_rise;
  logic  [CLASSES-1:0] reserve_seen;

  word_e               owner            [ROWS];
  logic                marked           [ROWS];

  assign take_done = req && ack && op == BLOCK_TAKE && granted;
  assign free_done = req && ack && op == BLOCK_FREE;

  // A returned block's words are free from the start of its release, which writes the merged
  // tag before it acknowledges
  assign freeing = req && op == BLOCK_FREE && 32'(mem_addr) >= 32'(base)
      && 32'(mem_addr) < 32'(base) + 32'(request_words);
  assign request_words = COUNT_W'(class_size(size_class));
  assign due_words = COUNT_W'(class_size(due_entry.size_class));
  assign due_refill_words = due_entry.refill ? COUNT_W'(class_size(due_entry.refill_class)) : '0;

  // Reserve words held now
  always_comb begin
    reserved = '0;
    for (int unsigned index = 0; index < CLASSES; index++) begin
      if (reserve_valid[index]) begin
        reserved = reserved + COUNT_W'(class_size(CLASS_W'(index)));
      end
    end
  end

  assign reserve_rise = reserve_valid & ~reserve_seen;

  // Look for clashes of a grant, a deferral and a tag write with the words' owners
  always_comb begin
    grant_clash = 1'b0;
    grant_marked = 1'b0;
    defer_clash = 1'b0;
    tag_clash = 1'b0;
    refill_marked = 1'b0;
    if (take_done) begin
      for (int unsigned word = 0; word < 32'(request_words); word++) begin
        if (32'(grant_base) + word >= ROWS) begin
          grant_clash = 1'b1;
        end else if (owner[32'(grant_base)+word] != (from_reserve ? WORD_RESERVE : WORD_FREE)) begin
          grant_clash = 1'b1;
        end
      end
      if (MERGING && 32'(grant_base) + 32'(request_words) <= ROWS) begin
        grant_marked = marked[32'(grant_base)] || marked[32'(grant_base)+32'(request_words)-1];
      end
    end
    if (defer_push) begin
      for (int unsigned word = 0; word < 32'(request_words); word++) begin
        if (32'(base) + word >= ROWS || owner[32'(base)+word] != WORD_TAKEN) begin
          defer_clash = 1'b1;
        end
      end
    end
    if (MERGING && mem_req && mem_ack && mem_we && is_tag(mem_wdata)) begin
      tag_clash = 32'(mem_addr) >= ROWS || (owner[32'(mem_addr)] != WORD_FREE && !freeing);
    end
    if (MERGING && reserve_write && ready) begin
      refill_marked = marked[32'(reserve_write_base)]
          || marked[32'(reserve_write_base)+32'(class_size(reserve_write_class))-1];
    end
  end

  // Follow every word through grants, deferrals, releases and reserve refills. A word that no
  // pool write has cleared may carry the marker, because memories start with any contents.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned word = 0; word < ROWS; word++) begin
        owner[word]  <= (word >= ROWS - reserve_fit_words(POOL, ROWS)) ? WORD_RESERVE : WORD_FREE;
        marked[word] <= 1'b1;
      end
      taken <= '0;
      deferred <= '0;
      refilling <= '0;
      reserve_seen <= CLASSES'((CLASSES + 1)'((CLASSES + 1)'(1) << RESERVE_CLASSES) - 1'b1);
    end else begin
      reserve_seen <= reserve_valid;
      if (mem_req && mem_ack && mem_we && 32'(mem_addr) < ROWS) begin
        marked[32'(mem_addr)] <= is_tag(mem_wdata);
      end
      if (take_done) begin
        for (int unsigned word = 0; word < 32'(request_words); word++) begin
          if (32'(grant_base) + word < ROWS) begin
            owner[32'(grant_base)+word] <= WORD_TAKEN;
          end
        end
      end
      if (free_done || defer_push) begin
        for (int unsigned word = 0; word < 32'(request_words); word++) begin
          if (32'(base) + word < ROWS) begin
            owner[32'(base)+word] <= free_done ? WORD_FREE : WORD_DEFERRED;
          end
        end
      end
      if (due_step) begin
        for (int unsigned word = 0; word < 32'(due_words); word++) begin
          if (32'(due_entry.base) + word < ROWS) begin
            owner[32'(due_entry.base)+word] <= (word < 32'(due_refill_words)) ? WORD_RESERVE
                : WORD_FREE;
          end
        end
      end
      taken <= taken + (take_done ? request_words : '0) - ((free_done || defer_push) ?
          request_words : '0);
      deferred <= deferred + (defer_push ? request_words : '0) - (due_step ? due_words : '0);
      refilling <= refilling + (due_step ? due_refill_words : '0) - ((reserve_rise != '0 && ready)
          ? refill_words(
          reserve_rise
      ) : '0);
    end
  end

  function automatic logic [COUNT_W-1:0] refill_words(input logic [CLASSES-1:0] rise);
    refill_words = '0;
    for (int unsigned index = 0; index < CLASSES; index++) begin
      if (rise[index]) begin
        refill_words = refill_words + COUNT_W'(class_size(CLASS_W'(index)));
      end
    end
  endfunction

  // A refill counts in the reserve from the cycle its reserve class turns valid
  assign balanced = 32'(free_words) + 32'(taken) + 32'(deferred) + 32'(refilling)
      - ((reserve_rise != '0 && ready) ? 32'(refill_words(
      reserve_rise
  )) : 0) + 32'(reserved) == ROWS;

  // Never hand out a word that is taken, deferred, free in another block or in reserve
  a_grant_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_clash);

  // Defer only words that are taken
  a_defer_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !defer_clash);

  // Free, taken, deferred and reserve words add up to the pool between operations
  a_balanced :
  assert property (@(posedge clk) disable iff (!rst_n) !idle || balanced);

  // The end words of a block handed out or put in reserve carry no marker, and a tag is written
  // only into free words, so no taken, deferred or reserve block shows the marker at its ends
  a_grant_unmarked :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_marked);

  a_tag_free_only :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_clash);

  a_reserve_unmarked :
  assert property (@(posedge clk) disable iff (!rst_n) !refill_marked);

  // A refill finds its reserve class empty, drawn by the delete that marked the block
  a_refill_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(due_step && due_entry.refill && 32'(due_entry.refill_class) < CLASSES
      && reserve_valid[INDEX_W'(due_entry.refill_class)]));

  // A pool held for an insert starts no release
  a_hold_blocks_release :
  assert property (@(posedge clk) disable iff (!rst_n) !(hold && defer_pop));

  // A deferral always finds room, because publishing writes wait for it
  a_defer_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(req && op == BLOCK_DEFER && defer_full));

  // Memory requests are held unchanged until granted
  a_mem_stable :
  assert property (@(posedge clk) disable iff (!rst_n) mem_req && !mem_ack |=> mem_req && $stable(
      mem_we
  ) && $stable(
      mem_addr
  ) && $stable(
      mem_wdata
  ));

  // Every access stays inside the pool
  a_mem_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n) mem_req |-> 32'(mem_addr) < ROWS);

  // Every request names a class of the pool
  a_class_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n) req |-> 32'(size_class) < CLASSES);

  // Only a pool with a reserve is asked to refill one
  a_refill_in_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      req && op == BLOCK_DEFER && refill |-> 32'(refill_class) + 1 <= RESERVE_CLASSES);

  // Block requests are held until acknowledged
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req && !ack |=> req && $stable(
      op
  ) && $stable(
      size_class
  ) && $stable(
      base
  ));

endmodule

bind fhd_alloc_node fhd_alloc_chk #(
    .POOL(POOL),
    .ROWS(ROWS),
    .CLASSES(LISTS),
    .MERGING(1'b1),
    .WORD_ADDR_W(POOL_ADDR_W)
) u_alloc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(link.req),
    .op(link.op),
    .size_class(link.size_class),
    .base(link.base),
    .refill(link.refill),
    .refill_class(link.refill_class),
    .hold(link.hold),
    .ack(link.ack),
    .granted(link.granted),
    .from_reserve(link.from_reserve),
    .grant_base(link.grant_base),
    .defer_push(defer_push),
    .defer_pop(defer_pop),
    .defer_full(link.defer_full),
    .due_step(due_step),
    .due_entry(due_entry),
    .idle(state == NODE_IDLE),
    .ready(state != NODE_INIT),
    .free_words(link.free_words),
    .reserve_valid(reserve_valid),
    .reserve_write(reserve_refill),
    .reserve_write_class(refill_index),
    .reserve_write_base(span_base),
    .mem_req(link.mem_req),
    .mem_we(link.mem_we),
    .mem_addr(link.mem_addr),
    .mem_wdata(link.mem_wdata),
    .mem_ack(link.mem_ack)
);

bind fhd_alloc_list fhd_alloc_chk #(
    .POOL(POOL),
    .ROWS(ROWS),
    .CLASSES(CLASSES),
    .MERGING(1'b0),
    .WORD_ADDR_W(POOL_ADDR_W)
) u_alloc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(link.req),
    .op(link.op),
    .size_class(link.size_class),
    .base(link.base),
    .refill(link.refill),
    .refill_class(link.refill_class),
    .hold(link.hold),
    .ack(link.ack),
    .granted(link.granted),
    .from_reserve(link.from_reserve),
    .grant_base(link.grant_base),
    .defer_push(defer_push),
    .defer_pop(defer_pop),
    .defer_full(link.defer_full),
    .due_step(due_step),
    .due_entry(due_entry),
    .idle(state == S_IDLE),
    .ready(1'b1),
    .free_words(link.free_words),
    .reserve_valid(reserve_valid),
    .reserve_write(reserve_refill),
    .reserve_write_class(defer_head.refill_class),
    .reserve_write_base(POOL_ADDR_W'(defer_head.base)),
    .mem_req(link.mem_req),
    .mem_we(link.mem_we),
    .mem_addr(link.mem_addr),
    .mem_wdata(link.mem_wdata),
    .mem_ack(link.mem_ack)
);

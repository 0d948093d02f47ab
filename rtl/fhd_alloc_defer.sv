// Deferred-free queue

module fhd_alloc_defer
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 push,
    input  defer_t               push_entry,
    input  logic                 pop,
    output defer_t               head,
    output logic                 due,
    output logic                 full,
    input  logic   [ POOL_W-1:0] query_pool,
    input  logic   [CLASS_W-1:0] query_class,
    output logic                 pool_pending,
    output logic                 class_pending
);

  typedef struct packed {
    defer_t             entry;
    logic [STAMP_W-1:0] release_stamp;
  } slot_t;

  slot_t                     slots       [DEFER_DEPTH];
  logic  [DEFER_INDEX_W-1:0] read_index;
  logic  [DEFER_INDEX_W-1:0] write_index;
  logic  [  DEFER_INDEX_W:0] count;
  logic  [      STAMP_W-1:0] now;
  logic  [      STAMP_W-1:0] head_wait;
  logic                      empty;

  // Count cycles for release stamps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // Store entries in arrival order
  always_ff @(posedge clk) begin
    if (push) begin
      slots[write_index] <= '{entry: push_entry, release_stamp: now + STAMP_W'(FREE_DELAY)};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_index <= '0;
      write_index <= '0;
      count <= '0;
    end else begin
      if (push) begin
        write_index <= write_index + 1'b1;
      end
      if (pop) begin
        read_index <= read_index + 1'b1;
      end
      count <= count + (DEFER_INDEX_W + 1)'(push) - (DEFER_INDEX_W + 1)'(pop);
    end
  end

  assign head = slots[read_index].entry;
  assign empty = (count == '0);
  assign full = (count == (DEFER_INDEX_W + 1)'(DEFER_DEPTH));

  // Release the head once its stamp has passed. The difference is read as signed, so an entry
  // that waits up to 2^(STAMP_W-1) cycles past its stamp is still seen as due.
  assign head_wait = now - slots[read_index].release_stamp;
  assign due = !empty && !head_wait[STAMP_W-1];

  // Look for waiting blocks of the pool and class in hand. Blocks that will refill a reserve
  // never reach a free list, so they do not count for the class.
  always_comb begin
    pool_pending  = 1'b0;
    class_pending = 1'b0;
    for (int unsigned index = 0; index < DEFER_DEPTH; index++) begin
      logic [DEFER_INDEX_W-1:0] age;
      age = DEFER_INDEX_W'(index) - read_index;
      if ((DEFER_INDEX_W + 1)'(age) < count && slots[index].entry.block.pool == query_pool) begin
        pool_pending = 1'b1;
        if (!slots[index].entry.refill && slots[index].entry.block.size_class == query_class) begin
          class_pending = 1'b1;
        end
      end
    end
  end

endmodule

// Deferred-free queue of one pool

module fhd_alloc_defer
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = fhd_alloc_pkg::DEFER_DEPTH,
    localparam int unsigned QUEUE_INDEX_W = $clog2(QUEUE_DEPTH)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [      STAMP_W-1:0] now,
    input  logic [      STAMP_W-1:0] release_stamp,
    input  logic                     push,
    input  defer_t                   push_entry,
    input  logic                     pop,
    output defer_t                   head,
    output logic                     head_due,
    output logic [QUEUE_INDEX_W:0]   due_count,
    output logic                     full,
    output logic                     pending,
    output logic                     due_step,
    output defer_t                   due_entry,
    input  logic [      CLASS_W-1:0] query_class,
    output logic                     class_pending
);

  typedef struct packed {
    defer_t             entry;
    logic [STAMP_W-1:0] release_stamp;
  } slot_t;

  slot_t                     slots      [QUEUE_DEPTH];
  logic  [QUEUE_INDEX_W-1:0] read_index;
  logic  [QUEUE_INDEX_W-1:0] due_index;
  logic  [QUEUE_INDEX_W-1:0] write_index;
  logic  [  QUEUE_INDEX_W:0] count;
  logic  [  QUEUE_INDEX_W:0] waiting;
  logic  [      STAMP_W-1:0] due_wait;

  // Store entries in arrival order
  always_ff @(posedge clk) begin
    if (push) begin
      slots[write_index] <= '{entry: push_entry, release_stamp: release_stamp};
    end
  end

  // Entries fall due in queue order, because stamps follow publishing order. The entry at the
  // due index is never more than FREE_DELAY cycles from its stamp, so the signed difference
  // cannot wrap.
  assign due_wait = now - slots[due_index].release_stamp;
  assign due_step = (waiting != '0) && !due_wait[STAMP_W-1];
  assign due_entry = slots[due_index].entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_index <= '0;
      due_index <= '0;
      write_index <= '0;
      count <= '0;
      waiting <= '0;
      due_count <= '0;
    end else begin
      if (push) begin
        write_index <= write_index + 1'b1;
      end
      if (due_step) begin
        due_index <= due_index + 1'b1;
      end
      if (pop) begin
        read_index <= read_index + 1'b1;
      end
      count <= count + (QUEUE_INDEX_W + 1)'(push) - (QUEUE_INDEX_W + 1)'(pop);
      waiting <= waiting + (QUEUE_INDEX_W + 1)'(push) - (QUEUE_INDEX_W + 1)'(due_step);
      due_count <= due_count + (QUEUE_INDEX_W + 1)'(due_step) - (QUEUE_INDEX_W + 1)'(pop);
    end
  end

  assign head = slots[read_index].entry;
  assign head_due = (due_count != '0);
  assign full = (count == (QUEUE_INDEX_W + 1)'(QUEUE_DEPTH));
  assign pending = (count != '0);

  // Look for a waiting block of the class in hand. Blocks that refill a reserve never reach a
  // free list whole, so they do not count.
  always_comb begin
    class_pending = 1'b0;
    for (int unsigned index = 0; index < QUEUE_DEPTH; index++) begin
      logic [QUEUE_INDEX_W-1:0] age;
      age = QUEUE_INDEX_W'(index) - read_index;
      if ((QUEUE_INDEX_W + 1)'(age) < count && !slots[index].entry.refill
          && slots[index].entry.size_class == query_class) begin
        class_pending = 1'b1;
      end
    end
  end

endmodule

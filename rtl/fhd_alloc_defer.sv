// Deferred-free queue of one pool

module fhd_alloc_defer
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = fhd_alloc_pkg::DEFER_DEPTH,
    parameter int unsigned BASE_W = BLOCK_ADDR_W,
    parameter bit CLASS_QUERY = 1'b1,
    parameter bit STORE_CLASS = 1'b1,
    localparam int unsigned QUEUE_INDEX_W = $clog2(QUEUE_DEPTH)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic   [    STAMP_W-1:0] now,
    input  logic   [    STAMP_W-1:0] release_stamp,
    input  logic                     push,
    input  defer_t                   push_entry,
    input  logic                     pop,
    output defer_t                   head,
    output logic                     head_due,
    output logic   [QUEUE_INDEX_W:0] due_count,
    output logic                     full,
    output logic                     pending,
    output logic                     due_step,
    output defer_t                   due_entry,
    // Only pools without merging ask for a block of one class
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic   [    CLASS_W-1:0] query_class,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     class_pending
);

  // Block bases keep only the pool's own address bits
  typedef struct packed {
    logic [BASE_W-1:0]  base;
    logic [CLASS_W-1:0] size_class;
    logic               refill;
    logic [CLASS_W-1:0] refill_class;
    logic [STAMP_W-1:0] release_stamp;
  } slot_t;

  slot_t                     slots       [QUEUE_DEPTH];
  logic  [QUEUE_INDEX_W-1:0] read_index;
  logic  [QUEUE_INDEX_W-1:0] due_index;
  logic  [QUEUE_INDEX_W-1:0] write_index;
  logic  [  QUEUE_INDEX_W:0] count;
  logic  [  QUEUE_INDEX_W:0] waiting;
  logic  [      STAMP_W-1:0] due_wait;

  // The stamp of a slot is read apart
  /* verilator lint_off UNUSEDSIGNAL */
  // A pool of one class and no reserve keeps no class or refill in its slots
  function automatic defer_t entry_of(input slot_t slot);
    entry_of = '0;
    entry_of.base = BLOCK_ADDR_W'(slot.base);
    if (STORE_CLASS) begin
      entry_of.size_class = slot.size_class;
      entry_of.refill = slot.refill;
      entry_of.refill_class = slot.refill_class;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Store entries in arrival order
  always_ff @(posedge clk) begin
    if (push) begin
      slots[write_index] <= '{
          base: BASE_W'(push_entry.base),
          size_class: push_entry.size_class,
          refill: push_entry.refill,
          refill_class: push_entry.refill_class,
          release_stamp: release_stamp
      };
    end
  end

  // Entries fall due in queue order, because stamps follow publishing order. The entry at the
  // due index is never more than FREE_DELAY cycles from its stamp, so the signed difference
  // cannot wrap.
  assign due_wait  = now - slots[due_index].release_stamp;
  assign due_step  = (waiting != '0) && !due_wait[STAMP_W-1];
  assign due_entry = entry_of(slots[due_index]);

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

  assign head = entry_of(slots[read_index]);
  assign head_due = (due_count != '0);
  assign full = (count == (QUEUE_INDEX_W + 1)'(QUEUE_DEPTH));
  assign pending = (count != '0);

  // Look for a waiting block of the class in hand. Blocks that refill a reserve never reach a
  // free list whole, so they do not count.
  if (CLASS_QUERY) begin : g_class_query
    always_comb begin
      class_pending = 1'b0;
      for (int unsigned index = 0; index < QUEUE_DEPTH; index++) begin
        logic [QUEUE_INDEX_W-1:0] age;
        age = QUEUE_INDEX_W'(index) - read_index;
        if ((QUEUE_INDEX_W + 1)'(age) < count && !slots[index].refill
            && slots[index].size_class == query_class) begin
          class_pending = 1'b1;
        end
      end
    end
  end else begin : g_no_class_query
    assign class_pending = 1'b0;
  end

endmodule

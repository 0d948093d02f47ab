// Deferred-free queue

module fhd_alloc_defer
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    input  logic   push,
    input  block_t push_block,
    input  logic   pop,
    output block_t head,
    output logic   due,
    output logic   full
);

  typedef struct packed {
    block_t             block;
    logic [STAMP_W-1:0] release_stamp;
  } entry_t;

  entry_t                     entries     [DEFER_DEPTH];
  logic   [DEFER_INDEX_W-1:0] read_index;
  logic   [DEFER_INDEX_W-1:0] write_index;
  logic   [  DEFER_INDEX_W:0] count;
  logic   [      STAMP_W-1:0] now;
  logic   [      STAMP_W-1:0] head_wait;
  logic                       empty;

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
      entries[write_index] <= '{block: push_block, release_stamp: now + STAMP_W'(FREE_DELAY)};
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

  assign head = entries[read_index].block;
  assign empty = (count == '0);
  assign full = (count == (DEFER_INDEX_W + 1)'(DEFER_DEPTH));

  // Release the head once its stamp has passed. The difference is read as signed, so an entry
  // that waits up to 2^(STAMP_W-1) cycles past its stamp is still seen as due.
  assign head_wait = now - entries[read_index].release_stamp;
  assign due = !empty && !head_wait[STAMP_W-1];

endmodule

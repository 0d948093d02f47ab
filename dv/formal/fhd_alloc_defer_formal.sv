// Deferred-free release delay proof harness

module fhd_alloc_defer_formal
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
(
    input logic                 clk,
    input logic                 push_request,
    input defer_t               push_entry,
    input logic                 pop_request,
    input logic                 pick,
    input logic   [ POOL_W-1:0] query_pool,
    input logic   [CLASS_W-1:0] query_class
);

  localparam int unsigned AGE_W = 8;

  logic                     past_valid = 1'b0;
  logic                     rst_n;
  logic                     push;
  logic                     pop;
  defer_t                   head;
  logic                     due;
  logic                     full;
  logic                     pool_pending;
  logic                     class_pending;

  logic                     tracking;
  logic                     tracked_done;
  defer_t                   tracked_entry;
  logic [DEFER_INDEX_W:0]   ahead;
  logic [        AGE_W-1:0] age;
  logic                     tracked_pop;

  // Push and pop as the allocator does: a push only when there is room, a pop only when due
  assign push = push_request && !full;
  assign pop  = pop_request && due;

  fhd_alloc_defer u_defer (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_entry(push_entry),
      .pop(pop),
      .head(head),
      .due(due),
      .full(full),
      .query_pool(query_pool),
      .query_class(query_class),
      .pool_pending(pool_pending),
      .class_pending(class_pending)
  );

  // Start in reset
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  assign rst_n = past_valid;

  // Follow one pushed entry, counting the entries ahead of it and its age
  assign tracked_pop = tracking && pop && ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking     <= 1'b0;
      tracked_done <= 1'b0;
      ahead        <= '0;
      age          <= '0;
    end else if (!tracking && !tracked_done) begin
      ahead <= ahead + (DEFER_INDEX_W + 1)'(push) - (DEFER_INDEX_W + 1)'(pop);
      if (push && pick) begin
        tracking      <= 1'b1;
        tracked_entry <= push_entry;
        age           <= AGE_W'(1);
        ahead         <= ahead - (DEFER_INDEX_W + 1)'(pop);
      end
    end else if (tracking) begin
      if (age != '1) begin
        age <= age + 1'b1;
      end
      if (tracked_pop) begin
        tracking     <= 1'b0;
        tracked_done <= 1'b1;
      end else if (pop) begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // Release no entry before the free delay, which covers a whole lookup
  a_release_delay :
  assert property (@(posedge clk) !rst_n || !tracked_pop || age >= AGE_W'(FREE_DELAY));

  a_delay_covers_lookup :
  assert property (@(posedge clk) FREE_DELAY > LOOKUP_LATENCY);

  // Release each entry once, in order and unchanged
  a_release_intact :
  assert property (@(posedge clk) !rst_n || !tracked_pop || head == tracked_entry);

endmodule

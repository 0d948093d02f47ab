// Deferred-free release delay and room proof harness

module fhd_alloc_defer_formal
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
(
    input logic                 clk,
    input logic                 publish_request,
    input logic                 push_request,
    input defer_t               push_entry,
    input logic                 pop_request,
    input logic                 pick,
    input logic   [CLASS_W-1:0] query_class
);

  localparam int unsigned AGE_W = 8;
  localparam int unsigned QUEUE_INDEX_W = $clog2(DEFER_DEPTH);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // A command defers its blocks in the cycles right after its publishing write, one per pool
  localparam int unsigned DEFER_WINDOW = POOLS + 2;

  logic                     past_valid = 1'b0;
  logic                     rst_n;
  logic   [    STAMP_W-1:0] now;
  logic   [    STAMP_W-1:0] release_stamp;
  logic                     publish;
  logic                     push;
  logic                     pop;
  defer_t                   head;
  logic                     head_due;
  logic   [QUEUE_INDEX_W:0] due_count;
  logic                     full;
  logic                     pending;
  logic                     due_step;
  defer_t                   due_entry;
  logic                     class_pending;

  logic                     defer_request;
  logic                     pushed;
  logic                     published;
  logic   [      AGE_W-1:0] since_publish;
  logic                     tracking;
  logic                     tracked_done;
  logic   [QUEUE_INDEX_W:0] ahead;
  logic   [      AGE_W-1:0] age;
  logic                     tracked_due;

  // Drive one pool's queue as the route update engine and the pool do. Publishing writes are a
  // fence apart and wait while the queue is full, each command defers at most one block of the
  // pool after its publishing write, and the pool takes a block only when it is due.
  assign publish = publish_request && !full && since_publish >= AGE_W'(PUBLISH_FENCE)
      && !push_request;
  assign defer_request = push_request && published && !pushed
      && since_publish < AGE_W'(DEFER_WINDOW);
  assign push = defer_request && !full;
  assign pop = pop_request && head_due;

  // Count cycles for release stamps, as fhd_alloc does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      release_stamp <= '0;
    end else begin
      now <= now + 1'b1;
      if (publish) begin
        release_stamp <= now + STAMP_W'(FREE_DELAY);
      end
    end
  end

  fhd_alloc_defer u_defer (
      .clk(clk),
      .rst_n(rst_n),
      .now(now),
      .release_stamp(release_stamp),
      .push(push),
      .push_entry(push_entry),
      .pop(pop),
      .head(head),
      .head_due(head_due),
      .due_count(due_count),
      .full(full),
      .pending(pending),
      .due_step(due_step),
      .due_entry(due_entry),
      .query_class(query_class),
      .class_pending(class_pending)
  );

  // Start in reset
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  assign rst_n = past_valid;

  // Time publishing writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      published     <= 1'b0;
      pushed        <= 1'b0;
      since_publish <= AGE_MAX;
    end else if (publish) begin
      published     <= 1'b1;
      pushed        <= 1'b0;
      since_publish <= AGE_W'(1);
    end else begin
      if (push) begin
        pushed <= 1'b1;
      end
      if (since_publish != AGE_MAX) begin
        since_publish <= since_publish + 1'b1;
      end
    end
  end

  // Follow one deferred block from the publishing write that unlinked it, counting the entries
  // that fall due ahead of it
  assign tracked_due = tracking && due_step && ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking     <= 1'b0;
      tracked_done <= 1'b0;
      ahead        <= '0;
      age          <= '0;
    end else if (!tracking && !tracked_done) begin
      ahead <= ahead + (QUEUE_INDEX_W + 1)'(push) - (QUEUE_INDEX_W + 1)'(due_step);
      if (push && pick) begin
        tracking <= 1'b1;
        age      <= (since_publish == AGE_MAX) ? AGE_MAX : since_publish + 1'b1;
        ahead    <= ahead - (QUEUE_INDEX_W + 1)'(due_step);
      end
    end else if (tracking) begin
      if (age != AGE_MAX) begin
        age <= age + 1'b1;
      end
      if (tracked_due) begin
        tracking     <= 1'b0;
        tracked_done <= 1'b1;
      end else if (due_step) begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // Find room for every block that a command defers after a publishing write that saw room
  a_defer_room :
  assert property (@(posedge clk) !rst_n || !defer_request || !full);

  // Release no block before the free delay after its publishing write, which covers a whole
  // lookup
  a_release_delay :
  assert property (@(posedge clk) !rst_n || !tracked_due || age >= AGE_W'(FREE_DELAY));

  a_delay_covers_lookup :
  assert property (@(posedge clk) FREE_DELAY > LOOKUP_LATENCY);

  // A block falls due exactly at the free delay after its publishing write, whatever the pool
  // is doing, so POOL_FREE counts it from then on
  a_release_bound :
  assert property (@(posedge clk) !rst_n || !tracking || age <= AGE_W'(FREE_DELAY));

endmodule

// Allocator ownership and balance proof harness

module fhd_alloc_formal
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
#(
    parameter  int unsigned POOL = POOL_RESULT,
    localparam int unsigned HELD_W = 2
) (
    input logic                    clk,
    input logic                    new_request,
    input logic                    new_publish,
    input block_op_e               new_op,
    input logic [     CLASS_W-1:0] new_class,
    input logic                    new_reserve,
    input logic                    new_refill,
    input logic [     CLASS_W-1:0] new_refill_class,
    input logic [      HELD_W-1:0] new_slot,
    input logic [BLOCK_ADDR_W-1:0] pick_word,
    input link_t                   stale_word
);

  localparam int unsigned HELD = 3;
  localparam int unsigned LINKS = 6;
  localparam int unsigned LINKS_W = 3;
  localparam int unsigned BUMP_WORDS = 8;
  localparam int unsigned RELEASE_DELAY = 4;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned COUNT_W = POOL_FREE_W;
  localparam logic [POOL_W-1:0] POOL_INDEX = POOL_W'(POOL);

  // Each pool holds its delete reserve and a short bump region below it
  localparam int unsigned POOL_ROWS[POOLS] = '{
      BUMP_WORDS,
      reserve_words(1) + BUMP_WORDS,
      reserve_words(2) + BUMP_WORDS,
      reserve_words(3) + BUMP_WORDS,
      reserve_words(4) + BUMP_WORDS,
      reserve_words(5) + BUMP_WORDS,
      reserve_words(6) + BUMP_WORDS,
      reserve_words(7) + BUMP_WORDS,
      reserve_words(8) + BUMP_WORDS,
      reserve_words(9) + BUMP_WORDS,
      reserve_words(10) + BUMP_WORDS,
      reserve_words(POOL_RESULT) + BUMP_WORDS
  };

  // Encoding of the allocator's idle state
  localparam logic [2:0] ALLOC_IDLE = 3'd0;

  fhd_alloc_if link ();
  fhd_stat_if stat ();

  logic                                     past_valid = 1'b0;
  logic                                     rst_n;
  logic     [BLOCK_ADDR_W-1:0]              chosen_word;

  logic                                     req;
  block_op_e                                op;
  logic     [     CLASS_W-1:0]              size_class;
  logic                                     use_reserve;
  logic                                     refill;
  logic     [     CLASS_W-1:0]              refill_class;
  logic     [      HELD_W-1:0]              slot;
  logic                                     legal;

  logic     [        HELD-1:0]              held_valid;
  logic     [        HELD-1:0][BLOCK_ADDR_W-1:0] held_base;
  logic     [        HELD-1:0][     CLASS_W-1:0] held_class;
  logic     [        HELD-1:0]              held_open;
  logic     [      HELD_W-1:0]              open_slot;
  logic     [SIZE_CLASSES-1:0]              owed;

  logic     [     COUNT_W-1:0]              free_mark;
  logic     [     COUNT_W-1:0]              moved;
  logic     [     COUNT_W-1:0]              moving;
  logic                                     settled;
  logic                                     balanced;

  logic                                     take_done;
  logic                                     free_done;
  logic                                     defer_done;
  logic     [BLOCK_WORDS_W-1:0]             size;
  logic                                     grant_covers;
  logic                                     request_covers;
  logic                                     release_covers;
  logic                                     releasing;
  defer_t                                   release_entry;
  logic                                     word_held;
  logic                                     word_deferred;
  logic                                     alloc_idle;

  logic                                     mem_ack;
  logic     [       LINKS-1:0]              link_valid;
  logic     [       LINKS-1:0][BLOCK_ADDR_W-1:0] link_addr;
  link_t    [       LINKS-1:0]              link_word;
  logic     [       LINKS-1:0]              link_hit;
  logic     [       LINKS-1:0]              link_open;
  logic     [     LINKS_W-1:0]              open_link;
  logic                                     link_full;
  link_t                                    read_word;
  logic     [  LAT_RESULT-1:0]              read_valid;
  link_t    [  LAT_RESULT-1:0]              read_data;

  // Shorten the release delay and the queue so that releases come within the depth
  fhd_alloc #(
      .POOL_ROWS(POOL_ROWS),
      .RELEASE_DELAY(RELEASE_DELAY),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .link(link),
      .stat(stat)
  );

  // Look into the allocator for its idle state and its deferred-queue releases
  assign alloc_idle    = u_alloc.state == ALLOC_IDLE;
  assign releasing     = u_alloc.defer_pop;
  assign release_entry = u_alloc.defer_head;

  // Start in reset and pick one word to follow
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    if (!past_valid) begin
      chosen_word <= pick_word;
    end
  end

  assign rst_n = past_valid;

  // Find a free place for the next block taken
  always_comb begin
    held_open = ~held_valid;
    open_slot = '0;
    for (int unsigned index = HELD; index > 0; index--) begin
      if (held_open[index-1]) begin
        open_slot = HELD_W'(index - 1);
      end
    end
  end

  // Take or check within the pool's classes, and free or defer only a block in hand. A refill
  // names a reserve class drawn earlier and no larger than the block.
  always_comb begin
    legal = 1'b0;
    case (new_op)
      BLOCK_TAKE, BLOCK_CHECK: begin
        legal = 32'(new_class) < pool_classes(POOL) && held_open != '0 && !new_refill;
      end
      BLOCK_FREE, BLOCK_DEFER: begin
        legal = 32'(new_slot) < HELD && held_valid[new_slot]
            && (!new_refill || (new_op == BLOCK_DEFER && owed[new_refill_class]
            && new_refill_class <= held_class[new_slot]));
      end
      default: legal = 1'b0;
    endcase
  end

  // Raise a legal request and hold it until it is acknowledged
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req <= 1'b0;
    end else if (!req || link.ack) begin
      req          <= new_request && legal;
      op           <= new_op;
      size_class   <= (new_op inside {BLOCK_TAKE, BLOCK_CHECK}) ? new_class : held_class[new_slot];
      use_reserve  <= new_reserve;
      refill       <= new_refill;
      refill_class <= new_refill_class;
      slot         <= new_slot;
    end
  end

  assign link.req          = req;
  assign link.op           = op;
  assign link.pool         = POOL_INDEX;
  assign link.size_class   = size_class;
  assign link.base         = held_base[slot];
  assign link.use_reserve  = use_reserve;
  assign link.refill       = refill;
  assign link.refill_class = refill_class;
  assign link.publish      = new_publish;

  // Grant link words at once. A bank grants an update within one slot period, and the allocator
  // only stalls while it waits, so the wait is left out to reach more operations in the depth.
  assign mem_ack = link.mem_req;
  assign link.mem_ack = mem_ack;

  // Keep the link words written so far in a small table. A word never written reads as any
  // value, as an unwritten memory word would.
  always_comb begin
    link_open = ~link_valid;
    open_link = '0;
    for (int unsigned index = LINKS; index > 0; index--) begin
      if (link_open[index-1]) begin
        open_link = LINKS_W'(index - 1);
      end
    end
    read_word = stale_word;
    for (int unsigned index = 0; index < LINKS; index++) begin
      link_hit[index] = link_valid[index] && link_addr[index] == link.mem_addr;
      if (link_hit[index]) begin
        read_word = link_word[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_valid <= '0;
      link_full  <= 1'b0;
    end else if (mem_ack && link.mem_we) begin
      for (int unsigned index = 0; index < LINKS; index++) begin
        if (link_hit[index]) begin
          link_word[index] <= link.mem_wdata;
        end
      end
      if (link_hit == '0) begin
        if (link_open == '0) begin
          link_full <= 1'b1;
        end
        link_valid[open_link] <= 1'b1;
        link_addr[open_link]  <= link.mem_addr;
        link_word[open_link]  <= link.mem_wdata;
      end
    end
  end

  // Return read data at the pool's latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
    end else begin
      read_valid <= {read_valid[LAT_RESULT-2:0], mem_ack && !link.mem_we};
    end
    read_data <= {read_data[LAT_RESULT-2:0], read_word};
  end

  if (POOL == POOL_RESULT) begin : g_result_latency
    assign link.mem_rvalid = read_valid[LAT_RESULT-1];
    assign link.mem_rdata  = read_data[LAT_RESULT-1];
  end else begin : g_node_latency
    assign link.mem_rvalid = read_valid[LAT_NODE-1];
    assign link.mem_rdata  = read_data[LAT_NODE-1];
  end

  // Decode finished requests
  assign take_done  = req && link.ack && op == BLOCK_TAKE && link.granted;
  assign free_done  = req && link.ack && op == BLOCK_FREE;
  assign defer_done = req && link.ack && op == BLOCK_DEFER;
  assign size       = class_size(size_class);

  assign grant_covers = chosen_word >= link.grant_base
      && chosen_word < link.grant_base + BLOCK_ADDR_W'(size);
  assign request_covers = chosen_word >= link.base
      && chosen_word < link.base + BLOCK_ADDR_W'(size);
  assign release_covers = chosen_word >= release_entry.block.base
      && chosen_word < release_entry.block.base
      + BLOCK_ADDR_W'(class_size(release_entry.block.size_class));

  // Keep the blocks in hand and the reserve classes drawn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= '0;
      owed       <= '0;
    end else begin
      if (take_done) begin
        held_valid[open_slot] <= 1'b1;
        held_base[open_slot]  <= link.grant_base;
        held_class[open_slot] <= size_class;
        if (link.from_reserve) begin
          owed[size_class] <= 1'b1;
        end
      end
      if (free_done || defer_done) begin
        held_valid[slot] <= 1'b0;
      end
      if (defer_done && refill) begin
        owed[refill_class] <= 1'b0;
      end
    end
  end

  // Track the words that operations move in and out of the free count. A grant takes its words
  // from the free count unless it comes from the reserve, a free returns them, a deferral moves
  // allocated words to the queue, and a release returns its block less the reserve class it
  // refills. Free plus allocated plus deferred plus reserve words stay at the pool size exactly
  // when the free count moves by these amounts and starts at the pool size less the reserve.
  assign moving = (free_done ? COUNT_W'(size) : '0)
      - ((take_done && !link.from_reserve) ? COUNT_W'(size) : '0)
      + (releasing ? COUNT_W'(class_size(release_entry.block.size_class)) : '0)
      - ((releasing && release_entry.refill)
      ? COUNT_W'(class_size(release_entry.refill_class)) : '0);

  assign settled = alloc_idle && !link.ack;
  assign balanced = stat.pool_free[POOL] == free_mark + moved;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_mark <= COUNT_W'(POOL_ROWS[POOL] - reserve_words(POOL));
      moved     <= '0;
    end else if (settled) begin
      free_mark <= stat.pool_free[POOL];
      moved     <= moving;
    end else begin
      moved <= moved + moving;
    end
  end

  // Follow the chosen word through grants, returns and releases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_held     <= 1'b0;
      word_deferred <= 1'b0;
    end else begin
      if (take_done && grant_covers) begin
        word_held <= 1'b1;
      end
      if ((free_done || defer_done) && request_covers) begin
        word_held <= 1'b0;
      end
      if (defer_done && request_covers) begin
        word_deferred <= 1'b1;
      end
      if (releasing && release_covers) begin
        word_deferred <= 1'b0;
      end
    end
  end

  // Never hand out a word that is allocated or waits for release
  a_exclusive :
  assert property (@(posedge clk) !rst_n || link_full || !take_done || !grant_covers
      || (!word_held && !word_deferred));

  // Keep every block inside its pool
  a_in_pool :
  assert property (@(posedge clk) !rst_n || !take_done
      || 32'(link.grant_base) + 32'(size) <= POOL_ROWS[POOL]);

  // Balance free, allocated, deferred and reserve words between operations
  a_balanced :
  assert property (@(posedge clk) !rst_n || !settled || balanced);

endmodule

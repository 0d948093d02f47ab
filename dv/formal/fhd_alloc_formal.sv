// Allocator pool ownership, balance and marker proof harness

module fhd_alloc_formal
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
#(
    parameter  int unsigned POOL = POOL_RESULT,
    parameter  int unsigned ROWS = 24,
    parameter  int unsigned HELD = 3,
    parameter  int unsigned RELEASE_DELAY = 4,
    parameter  int unsigned QUEUE_DEPTH = 2,
    parameter  int unsigned SCRIPT = 0,
    parameter  bit          GRANT_AT_ONCE = 1'b0,
    parameter  int unsigned LATENCY = (POOL == POOL_RESULT) ? LAT_RESULT : LAT_NODE,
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
    input logic                    new_hold,
    input logic                    bank_ack,
    input logic [BLOCK_ADDR_W-1:0] pick_word
);

  localparam int unsigned COUNT_W = 12;
  localparam bit MERGING = (POOL != 0) && (POOL != POOL_RESULT);
  localparam int unsigned CLASSES = pool_classes(POOL);
  localparam int unsigned RESERVE_CLASSES = reserve_fit_classes(POOL, ROWS);

  // Idle encoding of the list pools' state
  localparam logic [2:0] LIST_IDLE = 3'd0;

  // Bits of a word that the pool reads: the type bit, the level count and the key field
  localparam int unsigned KEPT_W = 1 + SKIP_LEVELS_W + SKIP_KEY_W;

  logic                                     past_valid = 1'b0;
  logic                                     rst_n;
  logic     [BLOCK_ADDR_W-1:0]              chosen_word;
  logic     [     STAMP_W-1:0]              now;
  logic     [     STAMP_W-1:0]              release_stamp;

  logic                                     req;
  block_op_e                                op;
  logic     [     CLASS_W-1:0]              size_class;
  logic                                     use_reserve;
  logic                                     refill;
  logic     [     CLASS_W-1:0]              refill_class;
  logic     [      HELD_W-1:0]              slot;
  logic                                     legal;
  logic                                     ack;
  logic                                     granted;
  logic                                     from_reserve;
  logic     [BLOCK_ADDR_W-1:0]              grant_base;
  logic                                     defer_full;
  logic                                     start_ok;
  logic     [ POOL_FREE_W-1:0]              free_words;

  logic                                     mem_req;
  logic                                     mem_we;
  logic     [BLOCK_ADDR_W-1:0]              mem_addr;
  logic     [ALLOC_WORD_W-1:0]              mem_wdata;
  logic                                     mem_ack;
  logic     [     LATENCY-1:0]              read_valid;
  logic     [      KEPT_W-1:0]              read_kept     [LATENCY];
  logic     [      KEPT_W-1:0]              memory        [ROWS];
  logic     [ALLOC_WORD_W-1:0]              mem_rdata;

  logic     [        HELD-1:0]              held_valid;
  logic     [        HELD-1:0][BLOCK_ADDR_W-1:0] held_base;
  logic     [        HELD-1:0][     CLASS_W-1:0] held_class;
  logic     [        HELD-1:0]              held_open;
  logic     [      HELD_W-1:0]              open_slot;
  logic     [SIZE_CLASSES-1:0]              owed;

  logic                                     take_done;
  logic                                     free_done;
  logic                                     free_start;
  logic                                     defer_pop;
  logic                                     defer_done;
  logic     [BLOCK_WORDS_W-1:0]             size;
  logic                                     grant_covers;
  logic                                     request_covers;
  logic                                     due_covers;
  logic                                     due_step;
  defer_t                                   due_entry;
  logic                                     idle;
  logic                                     ready;
  logic                                     word_held;
  logic                                     word_deferred;
  logic                                     word_edge;
  logic     [     COUNT_W-1:0]              held_words;
  logic     [     COUNT_W-1:0]              deferred_words;
  logic     [     COUNT_W-1:0]              refill_words;
  logic     [     COUNT_W-1:0]              reserve_words;
  logic                                     reserve_edge;
  logic                                     chosen_marked;
  logic     [     COUNT_W-1:0]              refill_taken;

  // Start in reset and pick one word to follow
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    if (!past_valid) begin
      chosen_word <= pick_word;
    end
  end

  assign rst_n = past_valid;

  always_comb begin
    assume (32'(chosen_word) < ROWS);
  end

  // Release stamps, as fhd_alloc keeps them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      release_stamp <= '0;
    end else begin
      now <= now + 1'b1;
      if (new_publish) begin
        release_stamp <= now + STAMP_W'(RELEASE_DELAY);
      end
    end
  end

  // Pool link
  fhd_alloc_pool_if u_link ();

  assign u_link.req = req;
  assign u_link.op = op;
  assign u_link.size_class = size_class;
  assign u_link.base = held_base[slot];
  assign u_link.use_reserve = use_reserve;
  assign u_link.refill = refill;
  assign u_link.refill_class = refill_class;
  assign u_link.hold = new_hold;
  assign u_link.now = now;
  assign u_link.release_stamp = release_stamp;
  assign u_link.mem_ack = mem_ack;
  assign u_link.mem_rvalid = read_valid[LATENCY-1];
  assign u_link.mem_rdata = mem_rdata;

  assign ack = u_link.ack;
  assign granted = u_link.granted;
  assign from_reserve = u_link.from_reserve;
  assign grant_base = u_link.grant_base;
  assign defer_full = u_link.defer_full;
  assign start_ok = u_link.start_ok;
  assign mem_req = u_link.mem_req;
  assign mem_we = u_link.mem_we;
  assign mem_addr = u_link.mem_addr;
  assign mem_wdata = u_link.mem_wdata;
  assign free_words = u_link.free_words;

  if (MERGING) begin : g_node
    localparam int unsigned POOL_ADDR_W = node_addr_w(ROWS);

    logic [POOL_ADDR_W-1:0] reserve_base[CLASSES];

    fhd_alloc_node #(
        .POOL(POOL),
        .ROWS(ROWS),
        .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_pool (
        .clk(clk),
        .rst_n(rst_n),
        .link(u_link.pool)
    );

    assign due_step = u_pool.due_step;
    assign due_entry = u_pool.due_entry;
    assign defer_pop = u_pool.defer_pop;
    assign idle = u_pool.state == NODE_IDLE;
    assign ready = u_pool.state != NODE_INIT;

    // Reserve blocks, from the high half of each row of the pool's register file
    always_comb begin
      for (int unsigned index = 0; index < CLASSES; index++) begin
        reserve_base[index] = u_pool.u_lists.u_rows.g_flops.mem[index][2*POOL_ADDR_W-1:POOL_ADDR_W];
      end
    end

    // Reserve words and edges, as the pool holds them
    always_comb begin
      reserve_words = '0;
      reserve_edge = 1'b0;
      for (int unsigned index = 0; index < CLASSES; index++) begin
        if (u_pool.reserve_valid[index]) begin
          reserve_words = reserve_words + COUNT_W'(class_size(CLASS_W'(index)));
          if (32'(chosen_word) == 32'(reserve_base[index])
              || 32'(chosen_word) == 32'(reserve_base[index])
              + 32'(class_size(CLASS_W'(index))) - 1) begin
            reserve_edge = 1'b1;
          end
        end
      end
    end
  end else begin : g_list
    fhd_alloc_list #(
        .POOL(POOL),
        .ROWS(ROWS),
        .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_pool (
        .clk(clk),
        .rst_n(rst_n),
        .link(u_link.pool)
    );

    assign due_step = u_pool.due_step;
    assign due_entry = u_pool.due_entry;
    assign defer_pop = u_pool.defer_pop;
    assign idle = u_pool.state == LIST_IDLE;
    assign ready = 1'b1;
    assign reserve_edge = 1'b0;

    always_comb begin
      reserve_words = '0;
      for (int unsigned index = 0; index < CLASSES; index++) begin
        if (u_pool.reserve_valid[index]) begin
          reserve_words = reserve_words + COUNT_W'(class_size(CLASS_W'(index)));
        end
      end
    end
  end

  // Bank: grants come in any cycle the solver picks, and a word never written holds any value.
  // A read latency shorter than the bank's loses no behaviour, because the pool waits for the
  // read data and the solver can hold back the grant instead.
  assign mem_ack = mem_req && bank_ack;

  // Grant every access at once in the deeper jobs. The pool is idle or waits for its own access
  // while a grant is held back, so a late grant only moves the cycle in which the queue and the
  // requests meet the operation, and those stay free.
  if (GRANT_AT_ONCE) begin : g_grant
    always_comb begin
      assume (bank_ack);
    end
  end

  always_ff @(posedge clk) begin
    if (mem_ack && mem_we && 32'(mem_addr) < ROWS) begin
      memory[mem_addr] <= {mem_wdata[ROW_TYPE_BIT], mem_wdata[SKIP_LEVELS_W+SKIP_KEY_W+CHILD_BASE_W-1:CHILD_BASE_W]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
    end else begin
      read_valid <= (read_valid << 1) | LATENCY'(mem_ack && !mem_we);
    end
    read_kept[0] <= (32'(mem_addr) < ROWS) ? memory[mem_addr] : '0;
    for (int unsigned stage = 1; stage < LATENCY; stage++) begin
      read_kept[stage] <= read_kept[stage-1];
    end
  end

  always_comb begin
    mem_rdata = '0;
    mem_rdata[ROW_TYPE_BIT] = read_kept[LATENCY-1][KEPT_W-1];
    mem_rdata[SKIP_LEVELS_W+SKIP_KEY_W+CHILD_BASE_W-1:CHILD_BASE_W] = read_kept[LATENCY-1][KEPT_W-2:0];
  end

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
  // names a reserve class drawn earlier and no larger than the block, because a delete's copy
  // can fall in the class of the array it replaces.
  always_comb begin
    legal = 1'b0;
    case (new_op)
      BLOCK_TAKE, BLOCK_CHECK: begin
        legal = 32'(new_class) < CLASSES && held_open != '0 && !new_refill;
      end
      BLOCK_FREE, BLOCK_DEFER: begin
        legal = 32'(new_slot) < HELD && held_valid[new_slot]
            && (!new_refill || (new_op == BLOCK_DEFER && owed[new_refill_class]
            && new_refill_class <= held_class[new_slot]));
      end
      default: legal = 1'b0;
    endcase
  end

  // Command scripts of the cover jobs. Script 1 takes four one-word blocks and defers the
  // first, the third, the second and the fourth, so the third release merges both ways and the
  // last lowers the bump pointer. Script 2 fills the bump region, draws the reserve, frees the
  // block above the first and defers the first with a refill, so the rest merges above.
  typedef struct packed {
    block_op_e              op;
    logic [CLASS_W-1:0]     size_class;
    logic [HELD_W-1:0]      slot;
    logic                   use_reserve;
    logic                   refill;
  } script_step_t;

  localparam int unsigned SCRIPT_STEPS = (SCRIPT == 1) ? 8 : 6;
  localparam int unsigned SCRIPT_INDEX_W = 4;

  function automatic script_step_t script_step(input logic [SCRIPT_INDEX_W-1:0] index);
    script_step_t step;
    step = '{op: BLOCK_TAKE, size_class: '0, slot: '0, use_reserve: 1'b0, refill: 1'b0};
    if (SCRIPT == 1) begin
      case (index)
        4: step = '{op: BLOCK_DEFER, size_class: '0, slot: 2'd0, use_reserve: 1'b0, refill: 1'b0};
        5: step = '{op: BLOCK_DEFER, size_class: '0, slot: 2'd2, use_reserve: 1'b0, refill: 1'b0};
        6: step = '{op: BLOCK_DEFER, size_class: '0, slot: 2'd1, use_reserve: 1'b0, refill: 1'b0};
        7: step = '{op: BLOCK_DEFER, size_class: '0, slot: 2'd3, use_reserve: 1'b0, refill: 1'b0};
        default: ;
      endcase
    end else begin
      case (index)
        0: step.size_class = CLASS_W'(1);
        3: step.use_reserve = 1'b1;
        4: step = '{op: BLOCK_FREE, size_class: '0, slot: 2'd1, use_reserve: 1'b0, refill: 1'b0};
        5: step = '{op: BLOCK_DEFER, size_class: '0, slot: 2'd0, use_reserve: 1'b0, refill: 1'b1};
        default: ;
      endcase
    end
    return step;
  endfunction

  logic [SCRIPT_INDEX_W-1:0] script_index;
  script_step_t              script_next;

  assign script_next = script_step(script_index);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      script_index <= '0;
    end else if (!ack && !req && new_request && legal) begin
      script_index <= script_index + 1'b1;
    end
  end

  // Follow the script, one command after another, with every grant at once, no hold and no
  // publishing write, so that every deferred block falls due at once
  if (SCRIPT != 0) begin : g_script
    always_comb begin
      assume (bank_ack && !new_hold && !new_publish);
      if (rst_n && !req && 32'(script_index) < SCRIPT_STEPS) begin
        assume (new_request);
      end
      if (rst_n && !req && new_request) begin
        assume (32'(script_index) < SCRIPT_STEPS);
        assume (new_op == script_next.op);
        assume (new_slot == script_next.slot);
        assume (new_reserve == script_next.use_reserve);
        assume (new_refill == script_next.refill);
        assume (new_refill_class == '0);
        if (script_next.op == BLOCK_TAKE) begin
          assume (new_class == script_next.size_class);
        end
      end
    end
  end

  // Raise a legal request and hold it until it is acknowledged. A new request waits one cycle
  // after an acknowledgement, so that it sees the blocks in hand updated.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req <= 1'b0;
    end else if (ack) begin
      req <= 1'b0;
    end else if (!req) begin
      req          <= new_request && legal;
      op           <= new_op;
      size_class   <= (new_op inside {BLOCK_TAKE, BLOCK_CHECK}) ? new_class : held_class[new_slot];
      use_reserve  <= new_reserve;
      refill       <= new_refill;
      refill_class <= new_refill_class;
      slot         <= new_slot;
    end
  end

  // Decode finished requests
  assign take_done  = req && ack && op == BLOCK_TAKE && granted;
  assign free_done  = req && ack && op == BLOCK_FREE;
  assign free_start = req && op == BLOCK_FREE && idle && !defer_pop;
  assign defer_done = req && ack && op == BLOCK_DEFER;
  assign size       = class_size(size_class);

  assign grant_covers = chosen_word >= grant_base && chosen_word < grant_base + BLOCK_ADDR_W'(size);
  assign request_covers = chosen_word >= held_base[slot]
      && chosen_word < held_base[slot] + BLOCK_ADDR_W'(size);
  assign due_covers = chosen_word >= due_entry.base
      && chosen_word < due_entry.base + BLOCK_ADDR_W'(class_size(due_entry.size_class));

  // Keep the blocks in hand and the reserve classes drawn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= '0;
      owed       <= '0;
    end else begin
      if (take_done) begin
        held_valid[open_slot] <= 1'b1;
        held_base[open_slot]  <= grant_base;
        held_class[open_slot] <= size_class;
        if (from_reserve) begin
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

  // Count the words in hand, deferred and on their way to the reserve
  always_comb begin
    held_words = '0;
    for (int unsigned index = 0; index < HELD; index++) begin
      if (held_valid[index]) begin
        held_words = held_words + COUNT_W'(class_size(held_class[index]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deferred_words <= '0;
      refill_words   <= '0;
    end else begin
      deferred_words <= deferred_words + (defer_done ? COUNT_W'(size) : '0)
          - (due_step ? COUNT_W'(class_size(due_entry.size_class)) : '0);
      refill_words <= (due_step && due_entry.refill)
          ? refill_words + COUNT_W'(class_size(due_entry.refill_class)) : refill_words;
    end
  end

  // Follow the chosen word through grants, returns and releases, and note when it is the first
  // or last word of a block in hand or deferred. A returned block leaves the hand when the pool
  // starts to merge it, because its tags are written before the acknowledgement.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_held     <= 1'b0;
      word_deferred <= 1'b0;
      word_edge     <= 1'b0;
    end else begin
      if (take_done && grant_covers) begin
        word_held <= 1'b1;
        word_edge <= chosen_word == grant_base
            || chosen_word == grant_base + BLOCK_ADDR_W'(size) - 1'b1;
      end
      if ((free_start || defer_done) && request_covers) begin
        word_held <= 1'b0;
        word_edge <= defer_done && word_edge;
      end
      if (defer_done && request_covers) begin
        word_deferred <= 1'b1;
      end
      if (due_step && due_covers) begin
        word_deferred <= 1'b0;
        word_edge <= 1'b0;
      end
    end
  end

  assign chosen_marked = memory[chosen_word][KEPT_W-1]
      && memory[chosen_word][KEPT_W-2-:SKIP_LEVELS_W] == FREE_TAG_LEVELS;

  // Never hand out a word that is in hand or waits for release
  a_exclusive :
  assert property (@(posedge clk) !rst_n || !take_done || !grant_covers
      || (!word_held && !word_deferred));

  // Keep every block inside its pool
  a_in_pool :
  assert property (@(posedge clk) !rst_n || !take_done || 32'(grant_base) + 32'(size) <= ROWS);

  // Free, allocated, deferred and reserve words add up to the pool between operations. Words of
  // a refill count from the release cycle until the reserve takes them.
  a_balanced :
  assert property (@(posedge clk) !rst_n || !idle || !ready
      || 32'(free_words) + 32'(held_words) + 32'(deferred_words) + 32'(reserve_words)
      + 32'(refill_words) - 32'(refill_taken) == ROWS);

  // No marker in the first or last word of a block in hand, deferred or in reserve
  a_unmarked :
  assert property (@(posedge clk) !rst_n || !MERGING || !ready
      || !((word_edge && (word_held || word_deferred)) || reserve_edge) || !chosen_marked);

  // Releases that merge, as the cover jobs look for them
  if (MERGING) begin : g_merge
    logic below_merged;
    logic refill_release;
    logic merge_below;
    logic merge_above;
    logic lower_bump;

    assign merge_below = g_node.u_pool.state == NODE_BELOW
        && g_node.u_pool.access_done && g_node.u_pool.read_is_tag;
    assign merge_above = g_node.u_pool.state == NODE_ABOVE
        && g_node.u_pool.end_sum != g_node.u_pool.bump && g_node.u_pool.access_done
        && g_node.u_pool.read_is_tag;
    assign lower_bump = g_node.u_pool.state == NODE_ABOVE
        && g_node.u_pool.end_sum == g_node.u_pool.bump;

    // Note whether the release in progress came from a refill or merged below
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        below_merged   <= 1'b0;
        refill_release <= 1'b0;
      end else if (idle) begin
        below_merged   <= 1'b0;
        refill_release <= defer_pop && g_node.u_pool.defer_head.refill;
      end else if (merge_below) begin
        below_merged <= 1'b1;
      end
    end

    c_merge_below :
    cover property (@(posedge clk) rst_n && merge_below);

    c_merge_above :
    cover property (@(posedge clk) rst_n && merge_above);

    c_merge_both :
    cover property (@(posedge clk) rst_n && below_merged && merge_above);

    c_deferred_merge_both :
    cover property (@(posedge clk) rst_n && below_merged && merge_above
        && !g_node.u_pool.op_free);

    c_lower_bump_merged :
    cover property (@(posedge clk) rst_n && below_merged && lower_bump);

    c_refill_rest_merged :
    cover property (@(posedge clk) rst_n && refill_release && merge_above);
  end

  // Count refill words that have reached the reserve
  if (MERGING) begin : g_refill_node
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        refill_taken <= '0;
      end else if (g_node.u_pool.state == NODE_REFILL_DONE) begin
        refill_taken <= refill_taken + COUNT_W'(g_node.u_pool.refill_size);
      end
    end
  end else begin : g_refill_list
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        refill_taken <= '0;
      end else if (g_list.u_pool.defer_pop && g_list.u_pool.defer_head.refill) begin
        refill_taken <= refill_taken + COUNT_W'(class_size(g_list.u_pool.defer_head.refill_class));
      end
    end
  end

endmodule

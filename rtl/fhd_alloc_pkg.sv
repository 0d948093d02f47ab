// Block allocator definitions

package fhd_alloc_pkg;
  import fhd_pkg::*;

  localparam int unsigned POOL_W = 4;
  localparam int unsigned BLOCK_ADDR_W = RESULT_ADDR_W;
  localparam int unsigned BLOCK_WORDS_W = 8;
`ifdef FHD_FORMAL_ALLOC
  // Release stamps of the allocator proofs, whose release delay is under eight cycles
  localparam int unsigned STAMP_W = 4;
`else
  localparam int unsigned STAMP_W = 8;
`endif

  // Deferred blocks per pool. A command unlinks at most one block per pool, and publishing
  // writes wait while any pool's queue is full.
  localparam int unsigned DEFER_DEPTH = 4;

  // Releases due and not done in a pool, above which no command starts
  localparam int unsigned DUE_LIMIT = 2;

  localparam int unsigned POOL_ROWS_DEFAULT[POOLS] = '{
      LEVEL_ROWS[0],
      LEVEL_ROWS[1],
      LEVEL_ROWS[2],
      LEVEL_ROWS[3],
      LEVEL_ROWS[4],
      LEVEL_ROWS[5],
      LEVEL_ROWS[6],
      LEVEL_ROWS[7],
      LEVEL_ROWS[8],
      LEVEL_ROWS[9],
      LEVEL_ROWS[10],
      RESULT_ROWS
  };

  // States of a node pool's sequencer, which its word access module decodes as well
  typedef enum logic [4:0] {
    NODE_INIT,
    NODE_IDLE,
    NODE_POP,
    NODE_CLEAR_FIRST,
    NODE_CLEAR_LAST,
    NODE_RESPOND,
    NODE_REFILL_FIRST,
    NODE_REFILL_LAST,
    NODE_REFILL_DONE,
    NODE_BELOW,
    NODE_BELOW_HEAD,
    NODE_ABOVE,
    NODE_UNLINK,
    NODE_UNLINK_PREV_READ,
    NODE_UNLINK_PREV_WRITE,
    NODE_UNLINK_NEXT_READ,
    NODE_UNLINK_NEXT_WRITE,
    NODE_MERGED,
    NODE_PUSH_OLD_READ,
    NODE_PUSH_OLD_WRITE,
    NODE_PUSH_FIRST,
    NODE_PUSH_LAST
  } node_state_e;

  // Address bits of a node pool, wide enough for the largest class even in a pool smaller
  // than it
  function automatic int unsigned node_addr_w(input int unsigned rows);
    return $clog2((rows + 1 > 128) ? rows + 1 : 128);
  endfunction

  // BLOCK_CHECK answers whether a take would be granted, and changes nothing but the pool's
  // hold, which keeps releases out until the insert's take in that pool
  typedef enum logic [1:0] {
    BLOCK_TAKE  = 2'd0,
    BLOCK_FREE  = 2'd1,
    BLOCK_DEFER = 2'd2,
    BLOCK_CHECK = 2'd3
  } block_op_e;

  // Free-list link of the level-0 and result pools, in the low bits of a free word
  typedef struct packed {
    logic                    valid;
    logic [BLOCK_ADDR_W-1:0] next;
  } link_t;

  localparam int unsigned LINK_W = $bits(link_t);

  // Words that the allocator reads and writes, a node row without the level-7 bitmap
  localparam int unsigned ALLOC_WORD_W = NODE_W;

  // Free-block tag of the node pools, carried in the key field of a skip row of
  // FREE_TAG_LEVELS levels. Both end words hold the size, and the first word the list links.
  localparam int unsigned TAG_SIZE_W = NODE_ADDR_W + 1;
  localparam int unsigned TAG_PAD_W = SKIP_KEY_W - TAG_SIZE_W - 2 * (NODE_ADDR_W + 1);

  typedef struct packed {
    logic [TAG_PAD_W-1:0]   pad;
    logic [TAG_SIZE_W-1:0]  size;
    logic                   prev_valid;
    logic [NODE_ADDR_W-1:0] prev;
    logic                   next_valid;
    logic [NODE_ADDR_W-1:0] next;
  } free_tag_t;

  function automatic logic [ALLOC_WORD_W-1:0] tag_word(input free_tag_t tag);
    skip_t row;
    row = '0;
    row.levels = FREE_TAG_LEVELS;
    row.key = tag;
    return {1'b1, row};
  endfunction

  function automatic logic is_tag(input logic [ALLOC_WORD_W-1:0] word);
    /* verilator lint_off UNUSEDSIGNAL */
    skip_t row;
    /* verilator lint_on UNUSEDSIGNAL */
    row = word[NODE_FIELDS_W-1:0];
    return word[ROW_TYPE_BIT] && (row.levels == FREE_TAG_LEVELS);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic free_tag_t tag_of(input logic [ALLOC_WORD_W-1:0] word);
    skip_t row;
    row = word[NODE_FIELDS_W-1:0];
    return row.key;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic [POOL_W-1:0]       pool;
    logic [BLOCK_ADDR_W-1:0] base;
    logic [CLASS_W-1:0]      size_class;
  } block_t;

  // Deferred block, and the reserve class its release refills
  typedef struct packed {
    logic [BLOCK_ADDR_W-1:0] base;
    logic [CLASS_W-1:0]      size_class;
    logic                    refill;
    logic [CLASS_W-1:0]      refill_class;
  } defer_t;

  // Words of every class code, zero past the last class
  typedef logic [(1 << CLASS_W)-1:0][BLOCK_WORDS_W-1:0] class_words_t;

  function automatic class_words_t class_words_table();
    class_words_table = '0;
    for (int unsigned c = 0; c < SIZE_CLASSES; c++) begin
      class_words_table[c] = BLOCK_WORDS_W'(CLASS_SIZE[c]);
    end
  endfunction

  localparam class_words_t CLASS_WORDS = class_words_table();

  // Read the class size from a table, because a compare per class costs far more gates
  function automatic logic [BLOCK_WORDS_W-1:0] class_size(input logic [CLASS_W-1:0] size_class);
    return CLASS_WORDS[size_class];
  endfunction

  // Smallest class that holds the given number of words
  function automatic logic [CLASS_W-1:0] class_of(input logic [BLOCK_WORDS_W-1:0] words);
    class_of = CLASS_W'(SIZE_CLASSES - 1);
    for (int unsigned c = SIZE_CLASSES; c > 0; c--) begin
      if (32'(words) <= CLASS_SIZE[c-1]) begin
        class_of = CLASS_W'(c - 1);
      end
    end
  endfunction

  // Largest class that fits in each number of words
  typedef logic [(1 << BLOCK_WORDS_W)-1:0][CLASS_W-1:0] words_class_t;

  function automatic words_class_t class_within_table();
    class_within_table = '0;
    for (int unsigned words = 0; words < (1 << BLOCK_WORDS_W); words++) begin
      for (int unsigned c = 0; c < SIZE_CLASSES; c++) begin
        if (CLASS_SIZE[c] <= words) begin
          class_within_table[words] = CLASS_W'(c);
        end
      end
    end
  endfunction

  localparam words_class_t CLASS_WITHIN = class_within_table();

  function automatic logic [CLASS_W-1:0] class_within(input logic [BLOCK_WORDS_W-1:0] words);
    return CLASS_WITHIN[words];
  endfunction

  // Free list of a block of the given size: the largest class within it, and the top list for
  // every larger block
  function automatic int unsigned list_of(input int unsigned words, input int unsigned lists);
    list_of = 0;
    for (int unsigned c = 0; c < lists; c++) begin
      if (CLASS_SIZE[c] <= words) begin
        list_of = c;
      end
    end
  endfunction

`ifdef FHD_FORMAL_ALLOC
  // Allocator proof size set, passed only by the allocator proofs: the first four classes in
  // every pool but level 0
  localparam int unsigned NODE_CLASSES = 4;
  localparam int unsigned RESULT_CLASSES = 4;
`else
  localparam int unsigned NODE_CLASSES = 32'(class_of(BLOCK_WORDS_W'(MAX_CHILD_ARRAY))) + 1;
  localparam int unsigned RESULT_CLASSES = SIZE_CLASSES;
`endif

  // Level 0 holds roots only, and child arrays never pass MAX_CHILD_ARRAY nodes
  function automatic int unsigned pool_classes(input int unsigned pool);
    if (pool == 0) begin
      return 1;
    end
    if (pool == POOL_RESULT) begin
      return RESULT_CLASSES;
    end
    return NODE_CLASSES;
  endfunction

  // Delete reserve: one block of every class a pool uses, none at level 0
  function automatic int unsigned reserve_classes(input int unsigned pool);
    return (pool == 0) ? 0 : pool_classes(pool);
  endfunction

  // Words below a class in the reserve area
  function automatic int unsigned reserve_offset(input int unsigned size_class);
    reserve_offset = 0;
    for (int unsigned c = 0; c < size_class; c++) begin
      reserve_offset += CLASS_SIZE[c];
    end
  endfunction

  function automatic int unsigned reserve_words(input int unsigned pool);
    return reserve_offset(reserve_classes(pool));
  endfunction

  // Reserve classes held in a pool of the given rows. A pool too small for the whole reserve,
  // as in the allocator proofs, keeps only the smallest classes that fill half of it, so deletes
  // of its larger arrays can wait for space.
  function automatic int unsigned reserve_fit_classes(input int unsigned pool,
                                                      input int unsigned rows);
    if (reserve_words(pool) <= rows) begin
      return reserve_classes(pool);
    end
    reserve_fit_classes = 0;
    for (int unsigned classes = 1; classes <= reserve_classes(pool); classes++) begin
      if (reserve_offset(classes) <= rows / 2) begin
        reserve_fit_classes = classes;
      end
    end
  endfunction

  function automatic int unsigned reserve_fit_words(input int unsigned pool,
                                                    input int unsigned rows);
    return reserve_offset(reserve_fit_classes(pool, rows));
  endfunction

endpackage

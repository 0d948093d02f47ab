// Route update engine definitions

package fhd_rupd_pkg;
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;

  // Banks are numbered like pools, with the root table last
  localparam int unsigned BANKS = POOLS + 1;
  localparam int unsigned BANK_ROOT = POOLS;
  localparam int unsigned BANK_W = 4;
  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned LENGTH_W = 7;
  localparam int unsigned COUNT_W = BLOCK_WORDS_W;
  localparam int unsigned INT_INDEX_W = 6;
  localparam int unsigned EXT_INDEX_W = 6;

  // Skip row work of a command
  typedef enum logic [1:0] {
    SKIP_NONE,
    SKIP_SPLIT,
    SKIP_MERGE_NODE,
    SKIP_MERGE_SURVIVOR
  } skip_mode_e;

  // Block work of the command in hand
  typedef enum logic [1:0] {
    PHASE_NONE,
    PHASE_CHECK,
    PHASE_TAKE,
    PHASE_UNLINK
  } block_phase_e;

  // Owner of the engine's one bank access
  typedef enum logic [2:0] {
    OWNER_NONE,
    OWNER_WALK,
    OWNER_COPY,
    OWNER_SKIP,
    OWNER_PUBLISH
  } access_owner_e;

  // Words on the engine's internal buses, wide enough for a level-7 row
  localparam int unsigned WORD_W = NODE_PORT_W;

  function automatic logic [COUNT_W-1:0] popcount(input logic [EXT_BITMAP_W-1:0] bits);
    popcount = '0;
    for (int unsigned index = 0; index < EXT_BITMAP_W; index++) begin
      popcount += COUNT_W'(bits[index]);
    end
  endfunction

  // Level whose node holds a trie length, with /66 kept at level 10
  function automatic logic [LEVEL_W-1:0] level_of(input logic [LENGTH_W-1:0] trie_length);
    level_of = '0;
    for (int unsigned index = 1; index < LEVELS; index++) begin
      if (32'(trie_length) >= STRIDE * index) begin
        level_of = LEVEL_W'(index);
      end
    end
  endfunction

  // Key bits of the levels from the given one down, first level in the top six bits
  function automatic logic [SKIP_KEY_W-1:0] key_window(input logic [TRIE_KEY_W-1:0] trie_key,
                                                       input logic [LEVEL_W-1:0] at_level);
    logic [TRIE_KEY_W+SKIP_KEY_W-1:0] padded;
    key_window = '0;
    padded = {trie_key, SKIP_KEY_W'(0)};
    for (int unsigned index = 0; index < LEVELS; index++) begin
      if (at_level == LEVEL_W'(index)) begin
        key_window = padded[TRIE_KEY_W+SKIP_KEY_W-1-STRIDE*index-:SKIP_KEY_W];
      end
    end
  endfunction

  // Six key bits that a level consumes
  function automatic logic [EXT_INDEX_W-1:0] chunk_of(input logic [TRIE_KEY_W-1:0] trie_key,
                                                      input logic [LEVEL_W-1:0] at_level);
    return EXT_INDEX_W'(key_window(trie_key, at_level) >> (SKIP_KEY_W - STRIDE));
  endfunction

  // Six bits of a skip key at the given position in its chain, taken as a key from level 0
  function automatic logic [EXT_INDEX_W-1:0] skip_chunk(input logic [SKIP_KEY_W-1:0] skip_key,
                                                        input logic [LEVEL_W-1:0] position);
    return chunk_of({skip_key, (TRIE_KEY_W - SKIP_KEY_W)'(0)}, position);
  endfunction

  // Keep the top six bits per level of a skip key and clear the rest
  function automatic logic [SKIP_KEY_W-1:0] skip_key_mask(input logic [LEVEL_W-1:0] levels);
    skip_key_mask = '0;
    for (int unsigned index = 0; index < SKIP_MAX_LEVELS; index++) begin
      if (LEVEL_W'(index) < levels) begin
        skip_key_mask[SKIP_KEY_W-1-STRIDE*index-:STRIDE] = '1;
      end
    end
  endfunction

  // Index of the lowest set bit
  function automatic logic [EXT_INDEX_W-1:0] lowest_set(input logic [EXT_BITMAP_W-1:0] bits);
    lowest_set = '0;
    for (int unsigned index = EXT_BITMAP_W; index > 0; index--) begin
      if (bits[index-1]) begin
        lowest_set = EXT_INDEX_W'(index - 1);
      end
    end
  endfunction

  // Skip row in the node fields of a row with the type bit set
  function automatic node7_t skip_row(input logic [LEVEL_W-1:0] levels,
                                      input logic [SKIP_KEY_W-1:0] skip_key,
                                      input logic [CHILD_BASE_W-1:0] target);
    skip_t fields;
    fields = '0;
    fields.levels = SKIP_LEVELS_W'(levels);
    fields.key = skip_key & skip_key_mask(levels);
    fields.target = target;
    skip_row = '0;
    skip_row.skip = 1'b1;
    skip_row.node = node_t'(fields);
  endfunction

endpackage

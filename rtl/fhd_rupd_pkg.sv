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

  // Words on the engine's internal buses, wide enough for a level-7 row
  localparam int unsigned WORD_W = NODE_PORT_W;

  function automatic logic [COUNT_W-1:0] popcount(input logic [EXT_BITMAP_W-1:0] bits);
    popcount = '0;
    for (int unsigned index = 0; index < EXT_BITMAP_W; index++) begin
      popcount += COUNT_W'(bits[index]);
    end
  endfunction

  // Six key bits that a level consumes
  function automatic logic [EXT_INDEX_W-1:0] chunk_of(input logic [TRIE_KEY_W-1:0] trie_key,
                                                      input logic [LEVEL_W-1:0] at_level);
    chunk_of = '0;
    for (int unsigned index = 0; index < LEVELS; index++) begin
      if (at_level == LEVEL_W'(index)) begin
        chunk_of = trie_key[TRIE_KEY_W-1-STRIDE*index-:STRIDE];
      end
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

endpackage

// Route update fresh path rows

module fhd_rupd_fresh
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic [ TRIE_KEY_W-1:0]                   key,
    input  logic [ NEXT_HOP_W-1:0]                   next_hop,
    input  logic [    LEVEL_W-1:0]                   prefix_level,
    input  logic                                     long_prefix,
    input  logic                                     slash48,
    input  logic [INT_INDEX_W-1:0]                   int_index,
    input  logic [    LEVEL_W-1:0]                   first_level,
    input  logic [      POOLS-1:0][BLOCK_ADDR_W-1:0] block_base,
    input  logic                                     load,
    input  logic [      POOLS-1:0]                   load_mask,
    input  logic [      POOLS-1:0]                   written,
    output logic [      POOLS-1:0]                   pending,
    output logic [     WORD_W-1:0]                   word        [POOLS]
);

  logic [   LEVEL_W-1:0] chain_level;
  logic [SKIP_KEY_W-1:0] chain_key;

  // Build a fresh path: the row at the first level, then one skip row for the levels that hold
  // nothing, then the node with the prefix. A root is never a skip row, so a path from the root
  // starts its chain at level 1.
  assign chain_level = (first_level == '0) ? LEVEL_W'(1) : first_level;
  assign chain_key   = key_window(key, chain_level);

  for (genvar node_level = 0; node_level < LEVELS; node_level++) begin : g_fresh
    localparam logic [LEVEL_W-1:0] NODE_LEVEL = LEVEL_W'(unsigned'(node_level));

    node7_t row;

    always_comb begin
      row = '0;
      if (NODE_LEVEL == prefix_level) begin
        if (long_prefix) begin
          row.node.ext_bitmap = EXT_BITMAP_W'(1'b1) << chunk_of(key, NODE_LEVEL);
        end else if (slash48) begin
          row.slash48_bitmap = SLASH48_BITMAP_W'(1'b1) << chunk_of(key, NODE_LEVEL);
        end else begin
          row.node.int_bitmap = INT_BITMAP_W'(1'b1) << int_index;
        end
        row.node.result_base = block_base[POOL_RESULT];
      end else if (NODE_LEVEL == chain_level) begin
        row = skip_row(prefix_level - chain_level, chain_key,
                       CHILD_BASE_W'(block_base[prefix_level]));
      end else if (node_level == 0) begin
        row.node.ext_bitmap = EXT_BITMAP_W'(1'b1) << chunk_of(key, NODE_LEVEL);
        row.node.child_base = CHILD_BASE_W'(block_base[1]);
      end
    end

    assign word[node_level] = WORD_W'(row);
  end

  assign word[POOL_RESULT] = WORD_W'(next_hop);

  // Rows still to be written, each cleared when its bank takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (load) begin
      pending <= load_mask;
    end else begin
      pending <= pending & ~written;
    end
  end

endmodule

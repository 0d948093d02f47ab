// Trie level checker

module fhd_trie_level_chk
  import fhd_pkg::*;
#(
    parameter int unsigned LEVEL = 0
) (
    // Whole rows and keys come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                      clk,
    input logic                      rst_n,
    input logic                      read_en,
    input logic                      in_valid,
    input logic                      in_active,
    input logic  [SKIP_LEVELS_W-1:0] in_pass,
    input logic                      data_valid,
    input logic                      data_read,
    input logic                      data_active,
    input logic  [SKIP_LEVELS_W-1:0] data_pass,
    input logic  [  NODE_ADDR_W-1:0] data_addr,
    input logic  [   TRIE_KEY_W-1:0] data_key,
    input logic                      data_hit,
    input logic  [RESULT_ADDR_W-1:0] data_ptr,
    input logic                      row_skip,
    input skip_t                     skip,
    input logic                      out_valid,
    input logic                      out_active,
    input logic  [SKIP_LEVELS_W-1:0] out_pass,
    input logic  [  NODE_ADDR_W-1:0] out_addr,
    input logic                      out_hit,
    input logic  [RESULT_ADDR_W-1:0] out_ptr
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam bit SKIP_ROWS = (LEVEL >= SKIP_FIRST_LEVEL) && (LEVEL + 1 < LEVELS);
  localparam int unsigned MAX_CHAIN = LEVELS - 1 - LEVEL;
  localparam int unsigned PADDED_W = TRIE_KEY_W + SKIP_KEY_W;

  logic passing;

  assign passing = data_valid && data_active && (data_pass != '0);

  // A level passed by a skip row never reads its bank
  a_pass_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_active && in_pass != '0 |-> !read_en);

  // A passing walk keeps its target, its count and its best match
  a_pass_keeps_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      passing |-> out_active && out_addr == data_addr && out_pass == data_pass - 1'b1 &&
      out_hit == data_hit && (!data_hit || out_ptr == data_ptr));

  // A walk that goes on never carries a pass count beyond the last level
  if (LEVEL + 1 < LEVELS) begin : g_pass_bound
    a_pass_in_levels :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && out_active |-> 32'(out_pass) <= LEVELS - 2 - LEVEL);
  end

  if (!SKIP_ROWS) begin : g_regular_only
    // Levels 0 and 10 hold regular rows only, so a row typed as a skip row ends the walk there
    a_skip_row_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
        data_read && row_skip |-> !out_active && out_hit == data_hit
        && (!data_hit || out_ptr == data_ptr));

    if (LEVEL == LEVELS - 1) begin : g_last
      a_last_not_passed :
      assert property (@(posedge clk) disable iff (!rst_n) !passing);
    end
  end else begin : g_skip
    // The key bits below the longest chain from this level are never compared
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  PADDED_W-1:0] padded_key;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SKIP_KEY_W-1:0] window;
    logic [SKIP_KEY_W-1:0] used;
    logic                  taken;
    logic                  levels_ok;
    logic                  chain_match;

    // Line up the key bits from this level with the stored chain bits
    assign padded_key = {data_key, {SKIP_KEY_W{1'b0}}} << (STRIDE * LEVEL);
    assign window = padded_key[PADDED_W-1-:SKIP_KEY_W];
    assign used = ~({SKIP_KEY_W{1'b1}} >> (STRIDE * skip.levels));
    assign taken = data_read && row_skip;
    assign levels_ok = (skip.levels != '0) && (skip.levels <= SKIP_LEVELS_W'(MAX_CHAIN));
    assign chain_match = (((window ^ skip.key) & used) == '0);

    // A row the engine writes has its unused key bits zero
    a_skip_unused_key :
    assert property (@(posedge clk) disable iff (!rst_n)
        taken && levels_ok |-> (skip.key & ~used) == '0);

    // A skip row holds no results, so the best match stands
    a_skip_keeps_best :
    assert property (@(posedge clk) disable iff (!rst_n)
        taken |-> out_hit == data_hit && (!data_hit || out_ptr == data_ptr));

    // A row whose chain would pass the last level ends the walk like a mismatch, and so does
    // the free-block tag of a node pool
    a_skip_bad_levels_end :
    assert property (@(posedge clk) disable iff (!rst_n) taken && !levels_ok |-> !out_active);

    a_free_tag_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
        taken && skip.levels == FREE_TAG_LEVELS |-> !out_active);

    // A mismatch ends the walk, and a match carries the target and the levels to pass
    a_skip_mismatch_ends :
    assert property (@(posedge clk) disable iff (!rst_n) taken && !chain_match |-> !out_active);

    a_skip_match_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
        taken && levels_ok && chain_match |-> out_active && out_addr == skip.target &&
        out_pass == skip.levels - 1'b1);
  end

endmodule

bind fhd_trie_level fhd_trie_level_chk #(
    .LEVEL(LEVEL)
) u_level_chk (
    .clk(clk),
    .rst_n(rst_n),
    .read_en(read_en),
    .in_valid(in_valid),
    .in_active(in_active),
    .in_pass(in_pass),
    .data_valid(data_valid),
    .data_read(data_read),
    .data_active(data_active),
    .data_pass(data_pass),
    .data_addr(data_addr),
    .data_key(data_key),
    .data_hit(data_hit),
    .data_ptr(data_ptr),
    .row_skip(rdata[fhd_pkg::ROW_TYPE_BIT]),
    .skip(skip),
    .out_valid(out_valid),
    .out_active(out_active),
    .out_pass(out_pass),
    .out_addr(out_addr),
    .out_hit(out_hit),
    .out_ptr(out_ptr)
);

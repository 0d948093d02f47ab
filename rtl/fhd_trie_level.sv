// Trie level stage

module fhd_trie_level
  import fhd_pkg::*;
#(
    parameter int unsigned LEVEL = 0,
    parameter int unsigned SEED  = 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
           fhd_slot_if.unit                     slot,
           fhd_bank_if.bank                     port,
    input  logic                                read_en,
    input  logic                                in_valid,
    input  logic                                in_active,
    input  logic            [  NODE_ADDR_W-1:0] in_addr,
    input  logic            [   TRIE_KEY_W-1:0] in_key,
    input  logic                                in_hit,
    input  logic            [RESULT_ADDR_W-1:0] in_ptr,
    output logic                                out_valid,
    output logic                                out_active,
    output logic            [  NODE_ADDR_W-1:0] out_addr,
    output logic            [   TRIE_KEY_W-1:0] out_key,
    output logic                                out_hit,
    output logic            [RESULT_ADDR_W-1:0] out_ptr
);

  localparam bit LAST = (LEVEL == LEVELS - 1);
  localparam int unsigned CHILD_MSB = TRIE_KEY_W - 1 - STRIDE * LEVEL;
  localparam int unsigned SEGMENT_W = 16;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned SMALL_W = 4;
  localparam int unsigned OFFSET_W = 7;
  localparam int unsigned SMALL_LENGTHS = STRIDE - 1;
  localparam int unsigned EXT_SEGMENTS = EXT_BITMAP_W / SEGMENT_W;
  localparam int unsigned TOP_BASE = (1 << (STRIDE - 1)) - 1;
  localparam int unsigned TOP_W = 1 << (STRIDE - 1);

  // Count a segment with a balanced adder tree
  function automatic logic [COUNT_W-1:0] count_segment(input logic [SEGMENT_W-1:0] bits);
    logic [7:0][1:0] pairs;
    logic [3:0][2:0] quads;
    logic [1:0][3:0] octets;
    for (int i = 0; i < 8; i++) begin
      pairs[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    end
    for (int i = 0; i < 4; i++) begin
      quads[i] = {1'b0, pairs[2*i]} + {1'b0, pairs[2*i+1]};
    end
    for (int i = 0; i < 2; i++) begin
      octets[i] = {1'b0, quads[2*i]} + {1'b0, quads[2*i+1]};
    end
    return {1'b0, octets[0]} + {1'b0, octets[1]};
  endfunction

  logic  [       NODE_W-1:0]               rdata;
  node_t                                   node;
  logic  [       STRIDE-1:0]               child;

  // Data cycle registers
  logic                                    data_valid;
  logic                                    data_active;
  logic  [   TRIE_KEY_W-1:0]               data_key;
  logic                                    data_hit;
  logic  [RESULT_ADDR_W-1:0]               data_ptr;

  // Counts found in the data cycle
  logic  [       STRIDE-1:0]               match;
  logic  [SMALL_LENGTHS-1:0][ SMALL_W-1:0] shorter_count;
  logic  [SMALL_LENGTHS-1:0][ SMALL_W-1:0] inside_count;
  logic  [      COUNT_W-1:0]               group4_count;
  logic  [              1:0][ COUNT_W-1:0] top_inside_count;
  logic  [              1:0][ COUNT_W-1:0] top_count;
  logic  [        TOP_W-1:0]               top_group;
  logic  [        TOP_W-1:0]               top_below;
  logic                                    ext_hit;
  logic  [ EXT_BITMAP_W-1:0]               ext_below;
  logic  [ EXT_SEGMENTS-1:0][ COUNT_W-1:0] ext_count;

  // Sum cycle registers
  logic                                    sum_valid;
  logic                                    sum_active;
  logic  [   TRIE_KEY_W-1:0]               sum_key;
  logic                                    sum_hit;
  logic  [RESULT_ADDR_W-1:0]               sum_ptr;
  logic  [       STRIDE-1:0]               sum_match;
  logic  [SMALL_LENGTHS-1:0][ SMALL_W-1:0] sum_shorter_count;
  logic  [SMALL_LENGTHS-1:0][ SMALL_W-1:0] sum_inside_count;
  logic  [      COUNT_W-1:0]               sum_group4_count;
  logic  [              1:0][ COUNT_W-1:0] sum_top_inside_count;
  logic  [              1:0][ COUNT_W-1:0] sum_top_count;
  logic                                    sum_ext_hit;
  logic  [ EXT_SEGMENTS-1:0][ COUNT_W-1:0] sum_ext_count;
  logic  [ CHILD_BASE_W-1:0]               sum_child_base;
  logic  [RESULT_BASE_W-1:0]               sum_result_base;

  // Sums found in the sum cycle
  logic  [       STRIDE-1:0][OFFSET_W-1:0] length_offset;
  logic  [     OFFSET_W-1:0]               internal_offset;
  logic  [     OFFSET_W-1:0]               internal_total;
  logic  [     OFFSET_W-1:0]               ext_offset;
  logic                                    internal_hit;
  logic                                    slash66_hit;
  logic  [  NODE_ADDR_W-1:0]               next_addr;
  logic  [RESULT_ADDR_W-1:0]               internal_ptr;
  logic  [RESULT_ADDR_W-1:0]               slash66_ptr;

  // Read the node in the access cycle
  fhd_bank #(
      .ROWS(LEVEL_ROWS[LEVEL]),
      .WIDTH(NODE_W),
      .PORT_ADDR_W(NODE_ADDR_W),
      .OFFSET(OFS_LEVEL0 + LEVEL_CYCLES * LEVEL),
      .SWEPT(1'b0),
      .SEED(SEED)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .slot(slot),
      .lookup_en(read_en),
      .lookup_addr(in_addr),
      .rdata(rdata),
      .port(port)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
    end else begin
      data_valid <= in_valid;
    end
  end

  // Hold the walk while the node is read
  always_ff @(posedge clk) begin
    data_active <= in_active;
    data_key <= in_key;
    data_hit <= in_hit;
    data_ptr <= in_ptr;
  end

  assign node  = node_t'(rdata);
  assign child = data_key[CHILD_MSB-:STRIDE];

  // Count prefixes of relative length 0 to 4
  always_comb begin
    for (int length = 0; length < SMALL_LENGTHS; length++) begin
      logic [SEGMENT_W-1:0] group;
      logic [SEGMENT_W-1:0] shorter;
      logic [SEGMENT_W-1:0] below;
      logic [   STRIDE-1:0] value;

      group = SEGMENT_W'(node.int_bitmap >> ((1 << length) - 1));
      group &= SEGMENT_W'((1 << (1 << length)) - 1);
      shorter = SEGMENT_W'(node.int_bitmap) & SEGMENT_W'((1 << ((1 << length) - 1)) - 1);
      value = child >> (STRIDE - length);
      below = group & ((SEGMENT_W'(1) << value) - SEGMENT_W'(1));

      match[length] = group[value[3:0]];
      shorter_count[length] = SMALL_W'(count_segment(shorter));
      inside_count[length] = SMALL_W'(count_segment(below));
    end
  end

  // Count the full group of relative length 4
  assign group4_count = count_segment(node.int_bitmap[2*SEGMENT_W-2:SEGMENT_W-1]);

  // Count prefixes of relative length 5
  assign top_group = node.int_bitmap[TOP_BASE+:TOP_W];
  assign top_below = top_group & ((TOP_W'(1) << child[STRIDE-1:1]) - TOP_W'(1));
  assign match[STRIDE-1] = top_group[child[STRIDE-1:1]];

  for (genvar half = 0; half < 2; half++) begin : g_top_half
    assign top_inside_count[half] = count_segment(top_below[half*SEGMENT_W+:SEGMENT_W]);
    assign top_count[half] = count_segment(top_group[half*SEGMENT_W+:SEGMENT_W]);
  end

  // Count external bits below the child index
  assign ext_hit   = node.ext_bitmap[child];
  assign ext_below = node.ext_bitmap & ((EXT_BITMAP_W'(1) << child) - EXT_BITMAP_W'(1));

  for (genvar segment = 0; segment < EXT_SEGMENTS; segment++) begin : g_ext_segment
    assign ext_count[segment] = count_segment(ext_below[segment*SEGMENT_W+:SEGMENT_W]);
  end

  // Register counts and bases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= data_valid;
    end
  end

  always_ff @(posedge clk) begin
    sum_active <= data_active;
    sum_key <= data_key;
    sum_hit <= data_hit;
    sum_ptr <= data_ptr;
    sum_match <= match;
    sum_shorter_count <= shorter_count;
    sum_inside_count <= inside_count;
    sum_group4_count <= group4_count;
    sum_top_inside_count <= top_inside_count;
    sum_top_count <= top_count;
    sum_ext_hit <= ext_hit;
    sum_ext_count <= ext_count;
    sum_child_base <= node.child_base;
    sum_result_base <= node.result_base;
  end

  // Form the offset of every relative length
  always_comb begin
    for (int length = 0; length < SMALL_LENGTHS; length++) begin
      length_offset[length] = OFFSET_W'(sum_shorter_count[length])
          + OFFSET_W'(sum_inside_count[length]);
    end
    length_offset[STRIDE-1] = OFFSET_W'(sum_shorter_count[SMALL_LENGTHS-1])
        + OFFSET_W'(sum_group4_count) + OFFSET_W'(sum_top_inside_count[0])
        + OFFSET_W'(sum_top_inside_count[1]);
  end

  // Pick the longest internal match
  always_comb begin
    internal_offset = '0;
    for (int length = 0; length < STRIDE; length++) begin
      if (sum_match[length]) begin
        internal_offset = length_offset[length];
      end
    end
  end

  assign internal_hit = |sum_match;
  assign internal_total = OFFSET_W'(sum_shorter_count[SMALL_LENGTHS-1])
      + OFFSET_W'(sum_group4_count) + OFFSET_W'(sum_top_count[0]) + OFFSET_W'(sum_top_count[1]);
  assign ext_offset = OFFSET_W'(sum_ext_count[0]) + OFFSET_W'(sum_ext_count[1])
      + OFFSET_W'(sum_ext_count[2]) + OFFSET_W'(sum_ext_count[3]);

  // Form child address and result pointers
  assign next_addr = sum_child_base + NODE_ADDR_W'(ext_offset);
  assign internal_ptr = sum_result_base + RESULT_ADDR_W'(internal_offset);
  assign slash66_ptr = sum_result_base + RESULT_ADDR_W'(internal_total + ext_offset);

  // The last level's external bitmap marks /66 prefixes, which outrank internal ones
  assign slash66_hit = LAST && sum_ext_hit;

  // Advance the walk to the next level
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_hit   <= 1'b0;
    end else begin
      out_valid <= sum_valid;
      out_hit   <= sum_valid && (sum_hit || (sum_active && (internal_hit || slash66_hit)));
    end
  end

  // A walk that has ended read no node, so its counts are stale and must not touch the pointer
  always_ff @(posedge clk) begin
    out_active <= sum_active && sum_ext_hit && !LAST;
    out_addr <= next_addr;
    out_key <= sum_key;
    out_ptr <= sum_ptr;
    if (sum_active && slash66_hit) begin
      out_ptr <= slash66_ptr;
    end else if (sum_active && internal_hit) begin
      out_ptr <= internal_ptr;
    end
  end

endmodule

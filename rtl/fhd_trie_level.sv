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
    input  logic            [SKIP_LEVELS_W-1:0] in_pass,
    input  logic            [  NODE_ADDR_W-1:0] in_addr,
    input  logic            [   TRIE_KEY_W-1:0] in_key,
    input  logic                                in_hit,
    input  logic            [RESULT_ADDR_W-1:0] in_ptr,
    output logic                                out_valid,
    output logic                                out_active,
    output logic            [SKIP_LEVELS_W-1:0] out_pass,
    output logic            [  NODE_ADDR_W-1:0] out_addr,
    output logic            [   TRIE_KEY_W-1:0] out_key,
    output logic                                out_hit,
    output logic            [RESULT_ADDR_W-1:0] out_ptr
);

  localparam bit LAST = (LEVEL == LEVELS - 1);
  localparam bit SLASH48 = (LEVEL == SLASH48_LEVEL);
  localparam bit BEYOND = LAST || SLASH48;
  localparam bit SKIP_ROWS = (LEVEL >= SKIP_FIRST_LEVEL) && (LEVEL + 1 < LEVELS);
  localparam int unsigned WIDTH = level_width(LEVEL);
  localparam int unsigned CHILD_MSB = TRIE_KEY_W - 1 - STRIDE * LEVEL;
  localparam int unsigned MASK_STAGE = LAT_NODE - 1;

  logic  [        WIDTH-1:0] rdata;
  node_t                     node;
  skip_t                     skip;

  // Walk state held while the node is read
  logic  [       LAT_NODE:1] pipe_valid;
  logic  [       LAT_NODE:1] pipe_read;
  logic                      pipe_active  [1:LAT_NODE];
  logic  [SKIP_LEVELS_W-1:0] pipe_pass    [1:LAT_NODE];
  logic  [  NODE_ADDR_W-1:0] pipe_addr    [1:LAT_NODE];
  logic  [   TRIE_KEY_W-1:0] pipe_key     [1:LAT_NODE];
  logic                      pipe_hit     [1:LAT_NODE];
  logic  [RESULT_ADDR_W-1:0] pipe_ptr     [1:LAT_NODE];

  // Child masks taken from the key one cycle ahead of the data
  logic  [       STRIDE-1:0] mask_child;
  logic  [ EXT_BITMAP_W-1:0] ext_below_q;

  // Data cycle
  logic                      data_valid;
  logic                      data_read;
  logic                      data_active;
  logic  [SKIP_LEVELS_W-1:0] data_pass;
  logic                      data_passing;
  logic  [  NODE_ADDR_W-1:0] data_addr;
  logic  [   TRIE_KEY_W-1:0] data_key;
  logic                      data_hit;
  logic  [RESULT_ADDR_W-1:0] data_ptr;
  logic  [       STRIDE-1:0] child;
  logic  [       STRIDE-1:0] match;
  logic  [RESULT_ADDR_W-1:0] length_ptr   [    STRIDE];
  logic  [RESULT_ADDR_W-1:0] internal_ptr;
  logic                      beyond_hit;
  logic  [RESULT_ADDR_W-1:0] beyond_ptr;
  logic                      node_hit;
  logic                      own_hit;
  logic  [RESULT_ADDR_W-1:0] own_ptr;
  logic                      is_skip;
  logic                      skip_match;
  logic                      ext_hit;
  logic  [  NODE_ADDR_W-1:0] child_addr;

  if (LAT_NODE < 2) begin : g_latency_check
    $error("fhd_trie_level: the child masks need a node latency of at least two cycles");
  end

  // Read the node in the request cycle
  fhd_bank #(
      .ROWS(LEVEL_ROWS[LEVEL]),
      .WIDTH(WIDTH),
      .PORT_ADDR_W(NODE_ADDR_W),
      .PORT_DATA_W(NODE_PORT_W),
      .OFFSET(OFS_LEVEL0 + LEVEL_CYCLES * LEVEL),
      .LATENCY(LAT_NODE),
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

  // Hold the walk until the node arrives
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
      pipe_read  <= '0;
    end else begin
      pipe_valid <= {pipe_valid[LAT_NODE-1:1], in_valid};
      pipe_read  <= {pipe_read[LAT_NODE-1:1], read_en};
    end
  end

  always_ff @(posedge clk) begin
    pipe_active[1] <= in_active;
    pipe_pass[1] <= in_pass;
    pipe_addr[1] <= in_addr;
    pipe_key[1] <= in_key;
    pipe_hit[1] <= in_hit;
    pipe_ptr[1] <= in_ptr;
    for (int stage = 2; stage <= LAT_NODE; stage++) begin
      pipe_active[stage] <= pipe_active[stage-1];
      pipe_pass[stage] <= pipe_pass[stage-1];
      pipe_addr[stage] <= pipe_addr[stage-1];
      pipe_key[stage] <= pipe_key[stage-1];
      pipe_hit[stage] <= pipe_hit[stage-1];
      pipe_ptr[stage] <= pipe_ptr[stage-1];
    end
  end

  assign data_valid = pipe_valid[LAT_NODE];
  assign data_read = pipe_read[LAT_NODE];
  assign data_active = pipe_active[LAT_NODE];
  assign data_pass = pipe_pass[LAT_NODE];
  assign data_addr = pipe_addr[LAT_NODE];
  assign data_key = pipe_key[LAT_NODE];
  assign data_hit = pipe_hit[LAT_NODE];
  assign data_ptr = pipe_ptr[LAT_NODE];

  // A walk passing this level under a skip row read nothing here
  assign data_passing = (data_pass != '0);

  // Decode the child index into masks before the data cycle, so counting starts at the row
  assign mask_child = pipe_key[MASK_STAGE][CHILD_MSB-:STRIDE];

  always_ff @(posedge clk) begin
    ext_below_q <= (EXT_BITMAP_W'(1) << mask_child) - EXT_BITMAP_W'(1);
  end

  assign node  = node_t'(rdata[NODE_FIELDS_W-1:0]);
  assign skip  = skip_t'(rdata[NODE_FIELDS_W-1:0]);
  assign child = data_key[CHILD_MSB-:STRIDE];

  // Count each candidate length against the result base
  for (genvar length = 0; length < STRIDE; length++) begin : g_length
    localparam int unsigned GROUP_BASE = (1 << length) - 1;
    localparam int unsigned GROUP_W = 1 << length;

    logic [GROUP_W-1:0] group;

    assign group = node.int_bitmap[GROUP_BASE+:GROUP_W];

    if (length == 0) begin : g_root
      assign match[length] = group[0];
      assign length_ptr[length] = node.result_base;
    end else begin : g_count
      logic [ length-1:0] value;
      logic [ length-1:0] mask_value;
      logic [GROUP_W-2:0] below_q;

      assign value = child[STRIDE-1-:length];
      assign match[length] = group[value];

      assign mask_value = mask_child[STRIDE-1-:length];

      always_ff @(posedge clk) begin
        below_q <= (GROUP_W - 1)'((32'd1 << mask_value) - 32'd1);
      end

      fhd_trie_count #(
          .BITS  (2 * GROUP_W - 2),
          .BASE_W(RESULT_ADDR_W)
      ) u_count (
          .bits({group[GROUP_W-2:0] & below_q, node.int_bitmap[GROUP_BASE-1:0]}),
          .base(node.result_base),
          .sum (length_ptr[length])
      );
    end
  end

  // Take the longest internal match
  always_comb begin
    internal_ptr = length_ptr[0];
    for (int length = 1; length < STRIDE; length++) begin
      if (match[length]) begin
        internal_ptr = length_ptr[length];
      end
    end
  end

  // Results past the internal ones: /48 at level 7, /66 at the last level
  if (BEYOND) begin : g_beyond
    logic [EXT_BITMAP_W-1:0] beyond_bitmap;

    if (SLASH48) begin : g_slash48
      assign beyond_bitmap = rdata[NODE7_W-1-:SLASH48_BITMAP_W];
    end else begin : g_slash66
      assign beyond_bitmap = node.ext_bitmap;
    end

    assign beyond_hit = beyond_bitmap[child];

    fhd_trie_count #(
        .BITS  (EXT_BITMAP_W + INT_BITMAP_W),
        .BASE_W(RESULT_ADDR_W)
    ) u_count (
        .bits({beyond_bitmap & ext_below_q, node.int_bitmap}),
        .base(node.result_base),
        .sum (beyond_ptr)
    );
  end else begin : g_internal_only
    assign beyond_hit = 1'b0;
    assign beyond_ptr = '0;
  end

  // Compare the key with a skip row's chain, one stride group per level it stands for. The
  // compare is much shallower than the counts, so it adds nothing to the data cycle.
  if (SKIP_ROWS) begin : g_skip
    logic [SKIP_MAX_LEVELS-1:0] group_differs;
    logic [SKIP_MAX_LEVELS-1:0] group_used;
    logic                       levels_ok;
    logic                       unused_skip;

    for (genvar group = 0; group < SKIP_MAX_LEVELS; group++) begin : g_group
      localparam int unsigned STORED_MSB = SKIP_KEY_W - 1 - STRIDE * group;

      assign group_used[group] = (skip.levels > SKIP_LEVELS_W'(group));

      // A group that would reach level 10 is only used by a row that fails the level bound
      if (LEVEL + group + 1 < LEVELS) begin : g_compare
        assign group_differs[group] =
            (data_key[CHILD_MSB-STRIDE*group-:STRIDE] != skip.key[STORED_MSB-:STRIDE]);
      end else begin : g_beyond_chain
        logic unused_stored;

        assign unused_stored = ^skip.key[STORED_MSB-:STRIDE];
        assign group_differs[group] = 1'b0;
      end
    end

    // End the walk at a row whose chain would pass the last level, as on a mismatch
    assign levels_ok = skip_levels_ok(LEVEL, skip.levels);

    assign is_skip = rdata[ROW_TYPE_BIT];
    assign skip_match = levels_ok && ~|(group_differs & group_used);
    assign unused_skip = ^skip.reserved;
  end else begin : g_no_skip
    // Levels 0 and 10 hold regular nodes only, so a row typed as a skip row ends the walk
    logic unused_skip;

    assign unused_skip = ^{skip.reserved, skip.key};
    assign is_skip = rdata[ROW_TYPE_BIT];
    assign skip_match = 1'b0;
  end

  // Form the next child address
  if (!LAST) begin : g_child
    assign ext_hit = node.ext_bitmap[child];

    fhd_trie_count #(
        .BITS  (EXT_BITMAP_W),
        .BASE_W(NODE_ADDR_W)
    ) u_count (
        .bits(node.ext_bitmap & ext_below_q),
        .base(node.child_base),
        .sum (child_addr)
    );
  end else begin : g_leaf
    // The last level has no children
    logic unused_child_base;

    assign unused_child_base = ^node.child_base;
    assign ext_hit = 1'b0;
    assign child_addr = '0;
  end

  // Steer the walk: carry a passing walk on, follow a skip row's target, or take the child
  always_comb begin
    out_active = data_active && ext_hit;
    out_pass   = '0;
    out_addr   = child_addr;
    if (data_passing) begin
      out_active = data_active;
      out_pass   = data_pass - 1'b1;
      out_addr   = data_addr;
    end else if (is_skip) begin
      out_active = data_active && skip_match;
      out_pass   = skip.levels - 1'b1;
      out_addr   = skip.target;
    end
  end

  // A walk that has ended or passes this level read no node, so the stale row must not touch
  // the pointer, and a skip row holds no results
  assign node_hit  = beyond_hit || (|match);
  assign own_hit   = data_read && !is_skip && node_hit;
  assign own_ptr   = beyond_hit ? beyond_ptr : internal_ptr;

  assign out_valid = data_valid;
  assign out_key   = data_key;
  assign out_hit   = data_valid && (data_hit || own_hit);
  assign out_ptr   = own_hit ? own_ptr : data_ptr;

endmodule

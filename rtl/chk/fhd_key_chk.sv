// Key unit checks

module fhd_key_chk
  import fhd_pkg::*;
(
    // Whole buses come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             accept,
    input logic                                             root_read,
    input logic                                             walk_valid,
    input logic       [   TRIE_KEY_W-1:0]                   trie_key,
    input logic                                             probe_valid,
    input acl_key_t                                         probe_key,
    input logic       [    ACL_BANKS-1:0][ ACL_INDEX_W-1:0] probe_bucket,
    input logic                                             host_valid,
    input logic                                             host_enable,
    input logic       [    HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_bucket,
    input logic                                             tuple_we,
    input logic       [      TUPLE_W-1:0]                   tuple_index,
    input tuple_cfg_t                                       tuple_value,
    input logic                                             range_we,
    input logic       [RANGE_INDEX_W-1:0]                   range_index,
    input range_cfg_t                                       range_value,
    input tuple_cfg_t [   ACL_TUPLES-1:0]                   tuples,
    input range_cfg_t [       RANGES-1:0]                   ranges
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned V4_TAIL_W = TRIE_KEY_W - V4_KEY_OFFSET - V4_ADDR_W;
  localparam int unsigned WALK_DELAY = OFS_LEVEL0 - OFS_PROBE;

  logic       [   OFS_LEVEL0-1:0] accepted;
  logic       [   WALK_DELAY-1:0] probe_v4;
  logic                           tuple_write;
  logic       [      TUPLE_W-1:0] tuple_write_index;
  tuple_cfg_t                     tuple_write_value;
  logic                           range_write;
  logic       [RANGE_INDEX_W-1:0] range_write_index;
  range_cfg_t                     range_write_value;
  logic                           buckets_in_range;

  // Track accepted keys to level 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= '0;
    end else begin
      accepted <= {accepted[OFS_LEVEL0-2:0], accept};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) root_read == accepted[OFS_ROOT-1])
  else $error("root read out of step with key acceptance");

  assert property (@(posedge clk) disable iff (!rst_n) probe_valid == accepted[OFS_PROBE-1])
  else $error("probe valid out of step with key acceptance");

  assert property (@(posedge clk) disable iff (!rst_n) host_valid == probe_valid)
  else $error("probe and host valid differ");

  assert property (@(posedge clk) disable iff (!rst_n) walk_valid == accepted[OFS_LEVEL0-1])
  else $error("walk valid out of step with key acceptance");

  // Check IPv4 placement
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_valid && !host_enable |-> probe_key.src[ADDR_W-1:V4_ADDR_W] == '0 &&
      probe_key.dst[ADDR_W-1:V4_ADDR_W] == '0)
  else $error("IPv4 key has upper address bits set");

  // Follow the key family from the probe to level 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_v4 <= '0;
    end else begin
      probe_v4 <= WALK_DELAY'({probe_v4, probe_valid && !host_enable});
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid && probe_v4[WALK_DELAY-1] |-> trie_key[TRIE_KEY_W-1-:V4_KEY_OFFSET] == '0 &&
      trie_key[V4_TAIL_W-1:0] == '0)
  else $error("IPv4 trie key not at its offset");

  // Check bucket ranges
  always_comb begin
    buckets_in_range = 1'b1;
    for (int b = 0; b < ACL_BANKS; b++) begin
      if (32'(probe_bucket[b]) >= ACL_ROWS) begin
        buckets_in_range = 1'b0;
      end
    end
    for (int w = 0; w < HOST_WAYS; w++) begin
      if (32'(host_bucket[w]) >= HOST_ROWS) begin
        buckets_in_range = 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) probe_valid |-> buckets_in_range)
  else $error("bucket index past the table");

  // Check configuration writes land the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tuple_write <= 1'b0;
      range_write <= 1'b0;
    end else begin
      tuple_write <= tuple_we;
      range_write <= range_we;
    end
    tuple_write_index <= tuple_index;
    tuple_write_value <= tuple_value;
    range_write_index <= range_index;
    range_write_value <= range_value;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      tuple_write |-> tuples[tuple_write_index] == tuple_write_value)
  else $error("tuple write not applied");

  assert property (@(posedge clk) disable iff (!rst_n)
      range_write |-> ranges[range_write_index] == range_write_value)
  else $error("range write not applied");

endmodule

bind fhd_key fhd_key_chk u_key_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .accept      (accept),
    .root_read   (u_root.lookup_en),
    .walk_valid  (walk.valid),
    .trie_key    (walk.trie_key),
    .probe_valid (probe.valid),
    .probe_key   (probe.key),
    .probe_bucket(probe.bucket),
    .host_valid  (host.valid),
    .host_enable (host.enable),
    .host_bucket (host.bucket),
    .tuple_we    (cfg.tuple_we),
    .tuple_index (cfg.tuple_index),
    .tuple_value (cfg.tuple_value),
    .range_we    (cfg.range_we),
    .range_index (cfg.range_index),
    .range_value (cfg.range_value),
    .tuples      (cfg.tuples),
    .ranges      (cfg.ranges)
);

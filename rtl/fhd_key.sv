// Key build, VRF root table and hashing

module fhd_key
  import fhd_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               key_valid,
    input logic               key_ready,
    input key_t               key_in,
          fhd_slot_if.unit    slot,
          fhd_cfg_if.holder   cfg,
          fhd_bank_if.bank    root_port,
          fhd_walk_if.key     walk,
          fhd_probe_if.keygen probe,
          fhd_host_if.key     host
);

  localparam int unsigned SCALED_W = HASH_W + 3;
  localparam int unsigned ROOT_SEED = 101;

  typedef logic [HASH_W-1:0][HOST_HASH_IN_W-1:0] host_matrix_t;

  localparam host_matrix_t WAY_MATRIX[HOST_WAYS] = '{
      fhd_h3_pkg::H3_HOST_WAY0,
      fhd_h3_pkg::H3_HOST_WAY1
  };

  logic                                          accept;
  key_t                                          key_clean;
  logic                                          valid_1;
  logic                                          valid_2;
  logic                                          valid_3;
  key_t                                          key_1;
  key_t                                          key_2;
  key_t                                          key_3;
  acl_key_t                                      acl_key_1;
  logic       [    ROOT_W-1:0]                   root_word;
  root_t                                         root_3;
  logic       [TRIE_KEY_W-1:0]                   trie_key_2;
  logic       [TRIE_KEY_W-1:0]                   trie_key_3;
  logic       [ HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_bucket_2;
  logic       [ HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_bucket_3;
  tuple_cfg_t [ACL_TUPLES-1:0]                   tuples;
  range_cfg_t [    RANGES-1:0]                   ranges;

  function automatic logic [HASH_W-1:0] h3_hash(input logic [HOST_HASH_IN_W-1:0] value,
                                                input host_matrix_t matrix);
    logic [HASH_W-1:0] hash;
    for (int j = 0; j < HASH_W; j++) begin
      hash[j] = ^(value & matrix[j]);
    end
    return hash;
  endfunction

  // Scale by five with a shift and an add, then keep the row bits
  function automatic logic [HOST_INDEX_W-1:0] host_row(input logic [HASH_W-1:0] hash);
    logic [SCALED_W-1:0] scaled;
    scaled = {hash, 2'b00} + SCALED_W'(hash);
    return HOST_INDEX_W'(scaled >> HOST_BUCKET_SHIFT);
  endfunction

  // Clear the upper address bits of IPv4 keys
  always_comb begin
    key_clean = key_in;
    if (key_in.family == FAMILY_V4) begin
      key_clean.src[ADDR_W-1:V4_ADDR_W] = '0;
      key_clean.dst[ADDR_W-1:V4_ADDR_W] = '0;
    end
  end

  assign accept = key_valid && key_ready;

  // Advance the valid chain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
      valid_2 <= 1'b0;
      valid_3 <= 1'b0;
    end else begin
      valid_1 <= accept;
      valid_2 <= valid_1;
      valid_3 <= valid_2;
    end
  end

  // Capture the key
  always_ff @(posedge clk) begin
    if (accept) begin
      key_1 <= key_clean;
    end
  end

  // Hold tuple masks and range checkers
  fhd_key_cfg u_cfg (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg)
  );

  assign tuples = cfg.tuples;
  assign ranges = cfg.ranges;

  // Read the VRF root table
  fhd_bank #(
      .ROWS       (ROOT_ROWS),
      .WIDTH      (ROOT_W),
      .PORT_ADDR_W(ROOT_INDEX_W),
      .OFFSET     (OFS_ROOT),
      .SWEPT      (1'b1),
      .SEED       (ROOT_SEED)
  ) u_root (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot       (slot),
      .lookup_en  (valid_1),
      .lookup_addr({key_1.family, key_1.vrf}),
      .rdata      (root_word),
      .port       (root_port)
  );

  // Prepare the ACL probe
  assign acl_key_1 = '{
          vrf: key_1.vrf,
          src: key_1.src,
          dst: key_1.dst,
          proto: key_1.proto,
          sport: key_1.sport,
          dport: key_1.dport,
          dscp: key_1.dscp
      };

  fhd_key_acl u_acl (
      .clk         (clk),
      .stage1_valid(valid_1),
      .stage2_valid(valid_2),
      .key         (acl_key_1),
      .family      (key_1.family),
      .tuples      (tuples),
      .ranges      (ranges),
      .tuple_active(probe.tuple_active),
      .range_hit   (probe.range_hit),
      .bucket      (probe.bucket)
  );

  // Place the address in the trie key
  always_comb begin
    if (key_2.family == FAMILY_V6) begin
      trie_key_2 = key_2.dst[ADDR_W-1-:TRIE_KEY_W];
    end else begin
      trie_key_2 = {
        {V4_KEY_OFFSET{1'b0}},
        key_2.dst[V4_ADDR_W-1:0],
        {(TRIE_KEY_W - V4_KEY_OFFSET - V4_ADDR_W) {1'b0}}
      };
    end
  end

  // Hash VRF and address for both host ways
  always_comb begin
    for (int w = 0; w < HOST_WAYS; w++) begin
      host_bucket_2[w] = host_row(h3_hash({key_2.vrf, key_2.dst}, WAY_MATRIX[w]));
    end
  end

  // Register stages 1 and 2
  always_ff @(posedge clk) begin
    if (valid_1) begin
      key_2 <= key_1;
    end
    if (valid_2) begin
      key_3         <= key_2;
      root_3        <= root_t'(root_word);
      trie_key_3    <= trie_key_2;
      host_bucket_3 <= host_bucket_2;
    end
  end

  // Walk request
  assign walk.valid = valid_3;
  assign walk.root_valid = root_3.valid;
  assign walk.root_ptr = root_3.ptr;
  assign walk.trie_key = trie_key_3;

  // ACL probe
  assign probe.valid = valid_3;
  assign probe.key = '{
          vrf: key_3.vrf,
          src: key_3.src,
          dst: key_3.dst,
          proto: key_3.proto,
          sport: key_3.sport,
          dport: key_3.dport,
          dscp: key_3.dscp
      };

  // Host probe
  assign host.valid = valid_3;
  assign host.tag = key_3.tag;
  assign host.enable = (key_3.family == FAMILY_V6);
  assign host.vrf = key_3.vrf;
  assign host.addr = key_3.dst;
  assign host.bucket = host_bucket_3;

endmodule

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

  localparam int unsigned ROOT_SEED = 101;

  // Hashing folds beside the first key register and scales in the next cycle
  localparam int unsigned HASH_STAGES = 2;
  localparam int unsigned HASH_START = OFS_PROBE - HASH_STAGES;

  typedef logic [HASH_W-1:0][HOST_HASH_IN_W-1:0] host_matrix_t;

  localparam host_matrix_t WAY_MATRIX[HOST_WAYS] = '{
      fhd_h3_pkg::H3_HOST_WAY0,
      fhd_h3_pkg::H3_HOST_WAY1
  };

  if (HASH_START < 1 || OFS_ROOT < 1 || OFS_ROOT > OFS_PROBE) begin : g_offset_check
    $error(
        "fhd_key: root offset %0d and probe offset %0d leave no key register", OFS_ROOT, OFS_PROBE
    );
  end

  if (OFS_LEVEL0 != OFS_ROOT + LAT_ROOT || OFS_LEVEL0 <= OFS_PROBE) begin : g_walk_check
    $error("fhd_key: level 0 offset %0d must follow the root read data and the probe", OFS_LEVEL0);
  end

  logic                                                  accept;
  key_t                                                  key_clean;
  logic       [          OFS_LEVEL0:1]                   valid_q;
  key_t       [           OFS_PROBE:1]                   key_q;
  logic       [OFS_LEVEL0:OFS_PROBE+1][  TRIE_KEY_W-1:0] trie_key_q;
  acl_key_t                                              acl_key;
  acl_key_t                                              probe_key;
  logic       [            ROOT_W-1:0]                   root_word;
  root_t                                                 root;
  logic       [        TRIE_KEY_W-1:0]                   trie_key;
  logic       [         HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_bucket;
  tuple_cfg_t [        ACL_TUPLES-1:0]                   tuples;
  range_cfg_t [            RANGES-1:0]                   ranges;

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
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[OFS_LEVEL0-1:1], accept};
    end
  end

  // Carry the key to the probe
  // The first register loads every cycle to keep key_valid off its enables.
  always_ff @(posedge clk) begin
    key_q[1] <= key_clean;
    for (int unsigned stage = 2; stage <= OFS_PROBE; stage++) begin
      if (valid_q[stage-1]) begin
        key_q[stage] <= key_q[stage-1];
      end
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
      .LATENCY    (LAT_ROOT),
      .SWEPT      (1'b1),
      .SEED       (ROOT_SEED)
  ) u_root (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot       (slot),
      .lookup_en  (valid_q[OFS_ROOT]),
      .lookup_addr({key_q[OFS_ROOT].family, key_q[OFS_ROOT].vrf}),
      .rdata      (root_word),
      .port       (root_port)
  );

  assign root = root_t'(root_word);

  // Prepare the ACL probe
  assign acl_key = '{
          vrf: key_q[HASH_START].vrf,
          src: key_q[HASH_START].src,
          dst: key_q[HASH_START].dst,
          proto: key_q[HASH_START].proto,
          sport: key_q[HASH_START].sport,
          dport: key_q[HASH_START].dport,
          dscp: key_q[HASH_START].dscp
      };

  fhd_key_acl u_acl (
      .clk         (clk),
      .stage1_valid(valid_q[HASH_START]),
      .stage2_valid(valid_q[HASH_START+1]),
      .key         (acl_key),
      .family      (key_q[HASH_START].family),
      .tuples      (tuples),
      .ranges      (ranges),
      .tuple_active(probe.tuple_active),
      .range_hit   (probe.range_hit),
      .bucket      (probe.bucket)
  );

  // Hash VRF and address for both host ways
  for (genvar w = 0; w < HOST_WAYS; w++) begin : g_host_way
    fhd_h3_fold #(
        .IN_W   (HOST_HASH_IN_W),
        .INDEX_W(HOST_INDEX_W),
        .SHIFT  (HOST_BUCKET_SHIFT),
        .MATRIX (WAY_MATRIX[w])
    ) u_fold (
        .clk     (clk),
        .fold_en (valid_q[HASH_START]),
        .value   ({key_q[HASH_START].vrf, key_q[HASH_START].dst}),
        .scale_en(valid_q[HASH_START+1]),
        .bucket  (host_bucket[w])
    );
  end

  // Place the address in the trie key
  always_comb begin
    if (key_q[OFS_PROBE].family == FAMILY_V6) begin
      trie_key = key_q[OFS_PROBE].dst[ADDR_W-1-:TRIE_KEY_W];
    end else begin
      trie_key = {
        {V4_KEY_OFFSET{1'b0}},
        key_q[OFS_PROBE].dst[V4_ADDR_W-1:0],
        {(TRIE_KEY_W - V4_KEY_OFFSET - V4_ADDR_W) {1'b0}}
      };
    end
  end

  // Carry the trie key to level 0
  always_ff @(posedge clk) begin
    if (valid_q[OFS_PROBE]) begin
      trie_key_q[OFS_PROBE+1] <= trie_key;
    end
    for (int unsigned stage = OFS_PROBE + 2; stage <= OFS_LEVEL0; stage++) begin
      if (valid_q[stage-1]) begin
        trie_key_q[stage] <= trie_key_q[stage-1];
      end
    end
  end

  // Walk request, root pointer straight from the root table read data
  assign walk.valid = valid_q[OFS_LEVEL0];
  assign walk.root_valid = root.valid;
  assign walk.root_ptr = root.ptr;
  assign walk.trie_key = trie_key_q[OFS_LEVEL0];

  // ACL probe
  assign probe_key = '{
          vrf: key_q[OFS_PROBE].vrf,
          src: key_q[OFS_PROBE].src,
          dst: key_q[OFS_PROBE].dst,
          proto: key_q[OFS_PROBE].proto,
          sport: key_q[OFS_PROBE].sport,
          dport: key_q[OFS_PROBE].dport,
          dscp: key_q[OFS_PROBE].dscp
      };

  assign probe.valid = valid_q[OFS_PROBE];
  assign probe.key = probe_key;

  // Host probe
  assign host.valid = valid_q[OFS_PROBE];
  assign host.tag = key_q[OFS_PROBE].tag;
  assign host.enable = (key_q[OFS_PROBE].family == FAMILY_V6);
  assign host.vrf = key_q[OFS_PROBE].vrf;
  assign host.addr = key_q[OFS_PROBE].dst;
  assign host.bucket = host_bucket;

endmodule

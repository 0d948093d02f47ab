// ACL update engine reference model

package fhd_aupd_ref_pkg;
  import fhd_pkg::*;

  localparam int unsigned RANGE_REF_W = $bits(range_ref_t);
  localparam int unsigned KERNEL_W = 2 * HASH_W;

  typedef logic [TUPLE_W+ACL_KEY_W+2*RANGE_REF_W-1:0] identity_t;
  typedef logic [TUPLE_W+ACL_RULE_W-1:0] stored_t;
  typedef logic [HOST_HASH_IN_W-1:0] host_key_t;

  // Hash an ACL key for one way
  function automatic int unsigned acl_bucket(input acl_key_t key, input int unsigned way);
    /*verilator no_inline_task*/
    logic [HASH_W-1:0] h;
    for (int j = 0; j < HASH_W; j++) begin
      h[j] = ^(key & ((way == 0) ? fhd_h3_pkg::H3_ACL_WAY0[j] : fhd_h3_pkg::H3_ACL_WAY1[j]));
    end
    return (int'(h) * 5) >> ACL_BUCKET_SHIFT;
  endfunction

  // Hash a host key for one way
  function automatic int unsigned host_bucket(input host_key_t key, input int unsigned way);
    /*verilator no_inline_task*/
    logic [HASH_W-1:0] h;
    for (int j = 0; j < HASH_W; j++) begin
      h[j] = ^(key & ((way == 0) ? fhd_h3_pkg::H3_HOST_WAY0[j] : fhd_h3_pkg::H3_HOST_WAY1[j]));
    end
    return (int'(h) * 5) >> HOST_BUCKET_SHIFT;
  endfunction

  // Image of one input bit under both hash matrices
  function automatic logic [KERNEL_W-1:0] column_image(input bit acl, input int unsigned bit_index);
    /*verilator no_inline_task*/
    logic [KERNEL_W-1:0] image;
    for (int j = 0; j < HASH_W; j++) begin
      if (acl) begin
        image[j] = fhd_h3_pkg::H3_ACL_WAY0[j][bit_index];
        image[HASH_W+j] = fhd_h3_pkg::H3_ACL_WAY1[j][bit_index];
      end else begin
        image[j] = fhd_h3_pkg::H3_HOST_WAY0[j][bit_index];
        image[HASH_W+j] = fhd_h3_pkg::H3_HOST_WAY1[j][bit_index];
      end
    end
    return image;
  endfunction

  // Find input differences that leave the hashes of the chosen ways unchanged, using only
  // allowed bits. H3 is linear, so a key XOR any such difference keeps those buckets.
  function automatic void kernel_vectors(input bit acl, input logic [ACL_KEY_W-1:0] allowed,
                                         input logic [1:0] ways, input int unsigned wanted,
                                         output logic [ACL_KEY_W-1:0] found[$]);
    /*verilator no_inline_task*/
    logic [KERNEL_W-1:0] basis_image[KERNEL_W];
    logic [ACL_KEY_W-1:0] basis_combo[KERNEL_W];
    bit have[KERNEL_W];
    int unsigned width;
    width = acl ? ACL_KEY_W : HOST_HASH_IN_W;
    found.delete();
    for (int p = 0; p < KERNEL_W; p++) begin
      have[p] = 1'b0;
    end
    for (int unsigned i = 0; i < width && found.size() < wanted; i++) begin
      logic [KERNEL_W-1:0] image;
      logic [ACL_KEY_W-1:0] combo;
      bit placed;
      if (!allowed[i]) begin
        continue;
      end
      image = column_image(acl, i) & {{HASH_W{ways[1]}}, {HASH_W{ways[0]}}};
      combo = '0;
      combo[i] = 1'b1;
      placed = 1'b0;
      for (int p = KERNEL_W - 1; p >= 0 && !placed; p--) begin
        if (image[p]) begin
          if (have[p]) begin
            image ^= basis_image[p];
            combo ^= basis_combo[p];
          end else begin
            have[p] = 1'b1;
            basis_image[p] = image;
            basis_combo[p] = combo;
            placed = 1'b1;
          end
        end
      end
      if (!placed) begin
        found.push_back(combo);
      end
    end
  endfunction

  function automatic identity_t identity_of(input logic [TUPLE_W-1:0] tuple, input acl_rule_t rule);
    /*verilator no_inline_task*/
    return {tuple, rule.key, rule.range0, rule.range1};
  endfunction

  // Expected table contents and configuration
  class fhd_aupd_model;
    tuple_cfg_t tuples[ACL_TUPLES];
    int unsigned rule_count[ACL_TUPLES];
    stored_t identities[identity_t];
    int unsigned rules[stored_t];
    logic [NEXT_HOP_W-1:0] hosts[host_key_t];

    function new();
      clear();
    endfunction

    function void clear();
      for (int t = 0; t < ACL_TUPLES; t++) begin
        tuples[t] = '0;
        rule_count[t] = 0;
      end
      identities.delete();
      rules.delete();
      hosts.delete();
    endfunction

    function bit claimed(input int unsigned tuple);
      return (tuple % 2 == 1) && tuples[tuple-1].valid && (tuples[tuple-1].family == FAMILY_V6);
    endfunction

    function bit wide(input int unsigned tuple);
      return tuples[tuple].valid && (tuples[tuple].family == FAMILY_V6);
    endfunction

    // Tuple mask write
    function status_e mask_status(input int unsigned tuple, input bit enable,
                                  input family_e family);
      bit mask_wide;
      mask_wide = enable && (family == FAMILY_V6);
      if ((mask_wide && (tuple % 2 == 1)) || claimed(tuple)) begin
        return ST_BAD_TUPLE;
      end
      if (rule_count[tuple] != 0) begin
        return ST_TUPLE_BUSY;
      end
      if (mask_wide && (tuples[tuple+1].valid || rule_count[tuple+1] != 0)) begin
        return ST_TUPLE_BUSY;
      end
      return ST_OK;
    endfunction

    function void apply_mask(input int unsigned tuple, input bit enable, input family_e family,
                             input acl_key_t mask);
      tuples[tuple] = enable ? '{valid: 1'b1, family: family, mask: mask} : '0;
    endfunction

    // ACL rule checks
    function bit rule_refused(input int unsigned tuple, input family_e family);
      return !tuples[tuple].valid || (tuples[tuple].family != family) || claimed(tuple);
    endfunction

    function acl_rule_t masked(input int unsigned tuple, input family_e family,
                               input acl_rule_t rule);
      acl_rule_t result;
      result = rule;
      if (family == FAMILY_V4) begin
        result.key.src = {{(ADDR_W - V4_ADDR_W) {1'b0}}, rule.key.src[V4_ADDR_W-1:0]};
        result.key.dst = {{(ADDR_W - V4_ADDR_W) {1'b0}}, rule.key.dst[V4_ADDR_W-1:0]};
      end
      result.key = result.key & tuples[tuple].mask;
      return result;
    endfunction

    function bit has_rule(input int unsigned tuple, input acl_rule_t rule);
      return identities.exists(identity_of(TUPLE_W'(tuple), rule));
    endfunction

    function void add_rule(input int unsigned tuple, input acl_rule_t rule);
      identities[identity_of(TUPLE_W'(tuple), rule)] = {TUPLE_W'(tuple), rule};
      rules[{TUPLE_W'(tuple), rule}] = 0;
      rule_count[tuple]++;
    endfunction

    function void remove_rule(input int unsigned tuple, input acl_rule_t rule);
      identity_t identity;
      identity = identity_of(TUPLE_W'(tuple), rule);
      rules.delete(identities[identity]);
      identities.delete(identity);
      rule_count[tuple]--;
    endfunction

    function int unsigned total_rules();
      return rules.num();
    endfunction
  endclass

endpackage

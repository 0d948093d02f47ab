// ACL probe preparation

module fhd_key_acl
  import fhd_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         stage1_valid,
    input  logic                                         stage2_valid,
    input  acl_key_t                                     key,
    input  family_e                                      family,
    input  tuple_cfg_t [ACL_TUPLES-1:0]                  tuples,
    input  range_cfg_t [    RANGES-1:0]                  ranges,
    output logic       [ACL_TUPLES-1:0]                  tuple_active,
    output logic       [    RANGES-1:0]                  range_hit,
    output logic       [ ACL_BANKS-1:0][ACL_INDEX_W-1:0] bucket
);

  typedef logic [HASH_W-1:0][ACL_KEY_W-1:0] acl_matrix_t;

  localparam acl_matrix_t WAY_MATRIX[ACL_WAYS] = '{
      fhd_h3_pkg::H3_ACL_WAY0,
      fhd_h3_pkg::H3_ACL_WAY1
  };

  logic     [ACL_TUPLES-1:0] claimed;
  logic     [ACL_TUPLES-1:0] active;
  acl_key_t [ACL_TUPLES-1:0] masked;
  logic     [    RANGES-1:0] range_match;
  logic     [ACL_TUPLES-1:0] active_2;
  logic     [    RANGES-1:0] range_hit_2;

  // Find odd tuples claimed by an IPv6 partner
  always_comb begin
    for (int t = 0; t < ACL_TUPLES; t++) begin
      claimed[t] = (t % 2 == 1) && tuples[t-(t%2)].valid && (tuples[t-(t%2)].family == FAMILY_V6);
      active[t]  = tuples[t].valid && (tuples[t].family == family) && !claimed[t];
    end
  end

  // Mask the key per tuple
  // Give a claimed tuple its partner's mask. Its banks then hold the high halves of the partner's
  // IPv6 rules and must be read at the partner's rows.
  always_comb begin
    for (int t = 0; t < ACL_TUPLES; t++) begin
      if (claimed[t]) begin
        masked[t] = key & tuples[t-(t%2)].mask;
      end else begin
        masked[t] = key & tuples[t].mask;
      end
    end
  end

  // Compare ports against every range checker
  always_comb begin
    for (int i = 0; i < RANGES; i++) begin
      logic [PORT_W-1:0] port;
      port = (ranges[i].field == RANGE_DPORT) ? key.dport : key.sport;
      range_match[i] = (ranges[i].low <= port) && (port <= ranges[i].high);
    end
  end

  // Fold every tuple in both ways beside the masking, then scale
  for (genvar t = 0; t < ACL_TUPLES; t++) begin : g_tuple
    for (genvar w = 0; w < ACL_WAYS; w++) begin : g_way
      fhd_h3_fold #(
          .IN_W   (ACL_KEY_W),
          .INDEX_W(ACL_INDEX_W),
          .SHIFT  (ACL_BUCKET_SHIFT),
          .MATRIX (WAY_MATRIX[w])
      ) u_fold (
          .clk     (clk),
          .fold_en (stage1_valid),
          .value   (masked[t]),
          .scale_en(stage2_valid),
          .bucket  (bucket[t*ACL_WAYS+w])
      );
    end
  end

  // Register the tuple and range flags beside the hash
  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      active_2    <= active;
      range_hit_2 <= range_match;
    end
    if (stage2_valid) begin
      tuple_active <= active_2;
      range_hit    <= range_hit_2;
    end
  end

endmodule

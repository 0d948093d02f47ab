// ACL bank slot compare

module fhd_acl_match
  import fhd_pkg::*;
  import fhd_acl_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  tuple_cfg_t     [    ACL_TUPLES-1:0] tuples,
    input  logic           [  ACL_TUPLES/2-1:0] pair_v6,
    input  logic                                probe_valid,
    input  acl_key_t                            key,
    input  logic           [    ACL_TUPLES-1:0] tuple_active,
    input  logic           [        RANGES-1:0] range_hit,
    input  acl_row_t       [     ACL_BANKS-1:0] rows,
    output logic                                candidates_valid,
    output acl_candidate_t [ACL_CANDIDATES-1:0] candidates
);

  acl_candidate_t [ACL_CANDIDATES-1:0] candidates_next;

  for (genvar bank = 0; bank < ACL_BANKS; bank++) begin : g_bank
    localparam int unsigned TUPLE = bank / ACL_WAYS;
    localparam int unsigned PAIR = TUPLE / 2;
    localparam bit ODD = (TUPLE % 2 == 1);
    localparam int unsigned PARTNER_BANK = ODD ? bank - ACL_WAYS : bank + ACL_WAYS;

    for (genvar slot_index = 0; slot_index < ACL_SLOTS; slot_index++) begin : g_slot
      acl_slot_t own_slot;
      acl_slot_t partner_slot;
      acl_rule_t rule;
      logic      stored;
      logic      hit;

      assign own_slot = rows[bank][slot_index];
      assign partner_slot = rows[PARTNER_BANK][slot_index];

      // Decode the slot, or the slot pair of an IPv6 tuple
      always_comb begin
        if (!ODD && pair_v6[PAIR]) begin
          rule   = unpack_v6_rule(partner_slot.payload, own_slot.payload);
          stored = own_slot.valid && partner_slot.valid;
        end else begin
          rule   = unpack_v4_rule(own_slot.payload);
          stored = own_slot.valid && !(ODD && pair_v6[PAIR]);
        end
      end

      assign hit = probe_valid && stored && tuple_active[TUPLE] && rule_matches(
          rule.key, rule.range0, rule.range1, key, tuples[TUPLE].mask, range_hit
      );
      assign candidates_next[bank*ACL_SLOTS+slot_index] = '{
              hit: hit,
              prio: rule.prio,
              rule_id: rule.rule_id,
              action: rule.action
          };
    end
  end

  // Register the compare result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidates_valid <= 1'b0;
    end else begin
      candidates_valid <= probe_valid;
    end
  end

  always_ff @(posedge clk) begin
    candidates <= candidates_next;
  end

endmodule

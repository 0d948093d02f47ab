// ACL candidate slot decode and compare

module fhd_aupd_acl_slots
  import fhd_pkg::*;
(
    input  logic                                     wide,
    input  acl_key_t                                 key,
    input  range_ref_t                               range0,
    input  range_ref_t                               range1,
    input  acl_row_t   [ACL_WAYS-1:0][          1:0] rows,
    output logic       [ACL_WAYS-1:0][ACL_SLOTS-1:0] match,
    output logic       [ACL_WAYS-1:0][ACL_SLOTS-1:0] occupied
);

  // Rule ID, priority and action are decoded but take no part in the identity
  /* verilator lint_off UNUSEDSIGNAL */
  acl_rule_t stored;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode and compare each slot. An IPv6 rule spans the low and high row of its way.
  always_comb begin
    for (int unsigned way = 0; way < ACL_WAYS; way++) begin
      for (int unsigned s = 0; s < ACL_SLOTS; s++) begin
        acl_slot_t low;
        acl_slot_t high;
        logic      present;

        low  = rows[way][0][s];
        high = rows[way][1][s];
        if (wide) begin
          stored = unpack_v6_rule(high.payload, low.payload);
          present = low.valid && high.valid;
          occupied[way][s] = low.valid || high.valid;
        end else begin
          stored = unpack_v4_rule(low.payload);
          present = low.valid;
          occupied[way][s] = low.valid;
        end
        match[way][s] = present && (stored.key == key) && (stored.range0 == range0) &&
            (stored.range1 == range1);
      end
    end
  end

endmodule

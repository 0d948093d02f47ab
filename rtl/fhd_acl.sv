// ACL lookup

module fhd_acl
  import fhd_pkg::*;
  import fhd_acl_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          fhd_slot_if.unit   slot,
          fhd_cfg_if.reader  cfg,
          fhd_probe_if.acl   probe,
          fhd_bank_if.bank   acl_port[ACL_BANKS],
          fhd_stash_if.acl   stash,
          fhd_acl_out_if.acl verdict
);

  // Bank rows arrive LAT_ACL cycles after the probe and are compared in that cycle. The winner
  // leaves the resolve tree and is delayed to the merge cycle.
  localparam int unsigned COMPARE_CYCLE = OFS_PROBE + LAT_ACL;
  localparam int unsigned RESOLVED_CYCLE = COMPARE_CYCLE + 1 + RESOLVE_CYCLES;
  localparam int unsigned ALIGN_STAGES = OFS_MERGE - RESOLVED_CYCLE;
  localparam int unsigned SEED_BASE = 301;

  tuple_cfg_t     [        ACL_TUPLES-1:0]                 tuples;
  logic           [      ACL_TUPLES/2-1:0]                 pair_v6;
  logic           [        ACL_TUPLES-1:0]                 tuple_read;
  logic           [         ACL_BANKS-1:0]                 update_req;
  logic           [         ACL_BANKS-1:0]                 update_ack;
  logic           [         ACL_ROW_W-1:0]                 bank_rdata        [ACL_BANKS];
  acl_row_t       [         ACL_BANKS-1:0]                 rows;

  logic           [           LAT_ACL-1:0]                 probe_valid_q;
  acl_key_t       [           LAT_ACL-1:0]                 probe_key_q;
  logic           [           LAT_ACL-1:0][ACL_TUPLES-1:0] probe_active_q;
  logic           [           LAT_ACL-1:0][    RANGES-1:0] probe_range_hit_q;

  logic                                                    bank_valid;
  acl_candidate_t [    ACL_CANDIDATES-1:0]                 bank_candidates;
  acl_candidate_t [     STASH_WINNERS-1:0]                 stash_candidates;
  acl_candidate_t [RESOLVE_CANDIDATES-1:0]                 candidates;

  logic                                                    resolved_valid;
  logic                                                    resolved_hit;
  logic           [         RULE_ID_W-1:0]                 resolved_rule_id;
  logic           [          ACTION_W-1:0]                 resolved_action;

  logic           [      ALIGN_STAGES-1:0]                 align_valid;
  logic           [      ALIGN_STAGES-1:0]                 align_hit;
  logic           [      ALIGN_STAGES-1:0][ RULE_ID_W-1:0] align_rule_id;
  logic           [      ALIGN_STAGES-1:0][  ACTION_W-1:0] align_action;

  assign tuples = cfg.tuples;

  // Mark tuple pairs whose even tuple is IPv6
  always_comb begin
    for (int unsigned pair = 0; pair < ACL_TUPLES / 2; pair++) begin
      pair_v6[pair] = tuples[2*pair].valid && (tuples[2*pair].family == FAMILY_V6);
    end
  end

  // Read a tuple's banks when it or its IPv6 partner is active
  always_comb begin
    for (int unsigned tuple = 0; tuple < ACL_TUPLES; tuple++) begin
      tuple_read[tuple] = probe.tuple_active[tuple];
      if (tuple % 2 == 1) begin
        tuple_read[tuple] |= probe.tuple_active[tuple-1] && pair_v6[tuple/2];
      end
    end
  end

  // Banks
  for (genvar bank = 0; bank < ACL_BANKS; bank++) begin : g_bank
    fhd_bank #(
        .ROWS(ACL_ROWS),
        .WIDTH(ACL_ROW_W),
        .PORT_ADDR_W(ACL_INDEX_W),
        .OFFSET(OFS_PROBE),
        .LATENCY(LAT_ACL),
        .SWEPT(1'b1),
        .SEED(SEED_BASE + bank)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .slot(slot),
        .lookup_en(probe.valid && tuple_read[bank/ACL_WAYS]),
        .lookup_addr(probe.bucket[bank]),
        .rdata(bank_rdata[bank]),
        .port(acl_port[bank])
    );

    assign rows[bank] = acl_row_t'(bank_rdata[bank]);
    assign update_req[bank] = acl_port[bank].req;
    assign update_ack[bank] = acl_port[bank].ack;
  end

  // Carry the probe to the cycle its rows arrive. The stash takes it one cycle after the probe.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_valid_q <= '0;
    end else begin
      probe_valid_q <= {probe_valid_q[LAT_ACL-2:0], probe.valid};
    end
  end

  always_ff @(posedge clk) begin
    probe_key_q[0] <= probe.key;
    probe_active_q[0] <= probe.tuple_active;
    probe_range_hit_q[0] <= probe.range_hit;
    for (int unsigned stage = 1; stage < LAT_ACL; stage++) begin
      probe_key_q[stage] <= probe_key_q[stage-1];
      probe_active_q[stage] <= probe_active_q[stage-1];
      probe_range_hit_q[stage] <= probe_range_hit_q[stage-1];
    end
  end

  // Compare bank slots and stash entries
  fhd_acl_match u_match (
      .clk(clk),
      .rst_n(rst_n),
      .tuples(tuples),
      .pair_v6(pair_v6),
      .probe_valid(probe_valid_q[LAT_ACL-1]),
      .key(probe_key_q[LAT_ACL-1]),
      .tuple_active(probe_active_q[LAT_ACL-1]),
      .range_hit(probe_range_hit_q[LAT_ACL-1]),
      .rows(rows),
      .candidates_valid(bank_valid),
      .candidates(bank_candidates)
  );

  fhd_acl_stash u_stash (
      .clk(clk),
      .rst_n(rst_n),
      .slot(slot),
      .stash(stash),
      .probe_valid(probe_valid_q[0]),
      .key(probe_key_q[0]),
      .tuple_active(probe_active_q[0]),
      .range_hit(probe_range_hit_q[0]),
      .candidates(stash_candidates)
  );

  // Resolve priority
  assign candidates[ACL_CANDIDATES-1:0] = bank_candidates;
  assign candidates[RESOLVE_CANDIDATES-1:ACL_CANDIDATES] = stash_candidates;

  fhd_acl_resolve u_resolve (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(bank_valid),
      .candidates(candidates),
      .out_valid(resolved_valid),
      .out_hit(resolved_hit),
      .out_rule_id(resolved_rule_id),
      .out_action(resolved_action)
  );

  // Delay the verdict to the merge cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      align_valid <= '0;
      align_hit   <= '0;
    end else begin
      align_valid <= {align_valid[ALIGN_STAGES-2:0], resolved_valid};
      align_hit   <= {align_hit[ALIGN_STAGES-2:0], resolved_hit};
    end
  end

  always_ff @(posedge clk) begin
    align_rule_id[0] <= resolved_rule_id;
    align_action[0]  <= resolved_action;
    for (int unsigned stage = 1; stage < ALIGN_STAGES; stage++) begin
      align_rule_id[stage] <= align_rule_id[stage-1];
      align_action[stage]  <= align_action[stage-1];
    end
  end

  assign verdict.valid = align_valid[ALIGN_STAGES-1];
  assign verdict.hit = align_valid[ALIGN_STAGES-1] && align_hit[ALIGN_STAGES-1];
  assign verdict.rule_id = align_rule_id[ALIGN_STAGES-1];
  assign verdict.action = align_action[ALIGN_STAGES-1];

endmodule

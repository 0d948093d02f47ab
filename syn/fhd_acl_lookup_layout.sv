// ACL banks, compare and priority resolve with flat ports

module fhd_acl_lookup_layout
  import fhd_pkg::*;
  import fhd_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot phase
    input logic [    PHASE_W-1:0] slot_phase,
    input logic                   slot_sweep,
    input logic [SWEEP_ROW_W-1:0] slot_sweep_row,

    // Tuple masks
    input logic [ACL_TUPLES-1:0][$bits(tuple_cfg_t)-1:0] cfg_tuples,

    // ACL probe
    input logic                                         probe_valid,
    input logic [$bits(acl_key_t)-1:0]                  probe_key,
    input logic [      ACL_TUPLES-1:0]                  probe_tuple_active,
    input logic [          RANGES-1:0]                  probe_range_hit,
    input logic [       ACL_BANKS-1:0][ACL_INDEX_W-1:0] probe_bucket,

    // ACL bank update ports
    input  logic [ACL_BANKS-1:0]                  acl_port_req,
    input  logic [ACL_BANKS-1:0]                  acl_port_we,
    input  logic [ACL_BANKS-1:0][ACL_INDEX_W-1:0] acl_port_addr,
    input  logic [ACL_BANKS-1:0][  ACL_ROW_W-1:0] acl_port_wdata,
    output logic [ACL_BANKS-1:0]                  acl_port_ack,
    output logic [ACL_BANKS-1:0]                  acl_port_rvalid,
    output logic [ACL_BANKS-1:0][  ACL_ROW_W-1:0] acl_port_rdata,

    // Probe to the stash and its winners back
    output logic                                                    stash_probe_valid,
    output logic [$bits(acl_key_t)-1:0]                             stash_probe_key,
    output logic [      ACL_TUPLES-1:0]                             stash_probe_tuple_active,
    output logic [          RANGES-1:0]                             stash_probe_range_hit,
    input  logic [   STASH_WINNERS-1:0][$bits(acl_candidate_t)-1:0] stash_candidates,

    // ACL verdict
    output logic                 verdict_valid,
    output logic                 verdict_hit,
    output logic [RULE_ID_W-1:0] verdict_rule_id,
    output logic [ ACTION_W-1:0] verdict_action
);

  localparam int unsigned COMPARE_CYCLE = OFS_PROBE + LAT_ACL;
  localparam int unsigned RESOLVED_CYCLE = COMPARE_CYCLE + 1 + RESOLVE_CYCLES;
  localparam int unsigned ALIGN_STAGES = OFS_MERGE - RESOLVED_CYCLE;
  localparam int unsigned SEED_BASE = 301;

  fhd_slot_if slot ();
  fhd_bank_if #(
      .ADDR_W(ACL_INDEX_W),
      .DATA_W(ACL_ROW_W)
  ) acl_port[ACL_BANKS] ();

  tuple_cfg_t     [        ACL_TUPLES-1:0]                 tuples;
  logic           [      ACL_TUPLES/2-1:0]                 pair_v6;
  logic           [        ACL_TUPLES-1:0]                 tuple_read;
  logic           [         ACL_ROW_W-1:0]                 bank_rdata        [ACL_BANKS];
  acl_row_t       [         ACL_BANKS-1:0]                 rows;

  logic           [           LAT_ACL-1:0]                 probe_valid_q;
  acl_key_t       [           LAT_ACL-1:0]                 probe_key_q;
  logic           [           LAT_ACL-1:0][ACL_TUPLES-1:0] probe_active_q;
  logic           [           LAT_ACL-1:0][    RANGES-1:0] probe_range_hit_q;

  logic                                                    bank_valid;
  acl_candidate_t [    ACL_CANDIDATES-1:0]                 bank_candidates;
  acl_candidate_t [RESOLVE_CANDIDATES-1:0]                 candidates;

  logic                                                    resolved_valid;
  logic                                                    resolved_hit;
  logic           [         RULE_ID_W-1:0]                 resolved_rule_id;
  logic           [          ACTION_W-1:0]                 resolved_action;

  logic           [      ALIGN_STAGES-1:0]                 align_valid;
  logic           [      ALIGN_STAGES-1:0]                 align_hit;
  logic           [      ALIGN_STAGES-1:0][ RULE_ID_W-1:0] align_rule_id;
  logic           [      ALIGN_STAGES-1:0][  ACTION_W-1:0] align_action;

  // Drive the unit inputs
  assign slot.phase = slot_phase;
  assign slot.sweep = slot_sweep;
  assign slot.sweep_row = slot_sweep_row;

  assign tuples = cfg_tuples;

  // Bring out the ACL bank ports
  for (genvar bank = 0; bank < ACL_BANKS; bank++) begin : g_acl_port
    assign acl_port[bank].req = acl_port_req[bank];
    assign acl_port[bank].we = acl_port_we[bank];
    assign acl_port[bank].addr = acl_port_addr[bank];
    assign acl_port[bank].wdata = acl_port_wdata[bank];
    assign acl_port_ack[bank] = acl_port[bank].ack;
    assign acl_port_rvalid[bank] = acl_port[bank].rvalid;
    assign acl_port_rdata[bank] = acl_port[bank].rdata;
  end

  // Mark tuple pairs whose even tuple is IPv6
  always_comb begin
    for (int unsigned pair = 0; pair < ACL_TUPLES / 2; pair++) begin
      pair_v6[pair] = tuples[2*pair].valid && (tuples[2*pair].family == FAMILY_V6);
    end
  end

  // Read a tuple's banks when it or its IPv6 partner is active
  always_comb begin
    for (int unsigned tuple = 0; tuple < ACL_TUPLES; tuple++) begin
      tuple_read[tuple] = probe_tuple_active[tuple];
      if (tuple % 2 == 1) begin
        tuple_read[tuple] |= probe_tuple_active[tuple-1] && pair_v6[tuple/2];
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
        .lookup_en(probe_valid && tuple_read[bank/ACL_WAYS]),
        .lookup_addr(probe_bucket[bank]),
        .rdata(bank_rdata[bank]),
        .port(acl_port[bank])
    );

    assign rows[bank] = acl_row_t'(bank_rdata[bank]);
  end

  // Carry the probe to the cycle its rows arrive
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_valid_q <= '0;
    end else begin
      probe_valid_q <= {probe_valid_q[LAT_ACL-2:0], probe_valid};
    end
  end

  always_ff @(posedge clk) begin
    probe_key_q[0] <= acl_key_t'(probe_key);
    probe_active_q[0] <= probe_tuple_active;
    probe_range_hit_q[0] <= probe_range_hit;
    for (int unsigned stage = 1; stage < LAT_ACL; stage++) begin
      probe_key_q[stage] <= probe_key_q[stage-1];
      probe_active_q[stage] <= probe_active_q[stage-1];
      probe_range_hit_q[stage] <= probe_range_hit_q[stage-1];
    end
  end

  // Hand the stash its probe one cycle after the probe
  assign stash_probe_valid = probe_valid_q[0];
  assign stash_probe_key = probe_key_q[0];
  assign stash_probe_tuple_active = probe_active_q[0];
  assign stash_probe_range_hit = probe_range_hit_q[0];

  // Compare bank slots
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

  assign verdict_valid = align_valid[ALIGN_STAGES-1];
  assign verdict_hit = align_valid[ALIGN_STAGES-1] && align_hit[ALIGN_STAGES-1];
  assign verdict_rule_id = align_rule_id[ALIGN_STAGES-1];
  assign verdict_action = align_action[ALIGN_STAGES-1];

endmodule

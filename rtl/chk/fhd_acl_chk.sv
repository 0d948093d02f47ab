// ACL lookup checker

module fhd_acl_chk
  import fhd_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic         [      PHASE_W-1:0]                  phase,
    input logic                                              sweep,
    input logic         [ ACL_TUPLES/2-1:0]                  pair_v6,
    input logic                                              probe_valid,
    input logic         [   ACL_TUPLES-1:0]                  tuple_active,
    input logic         [    ACL_BANKS-1:0][ACL_INDEX_W-1:0] bucket,
    input logic                                              stash_req,
    input logic         [STASH_INDEX_W-1:0]                  stash_index,
    input stash_entry_t                                      stash_entry,
    input logic                                              stash_ack,
    input logic                                              stash_rd_req,
    input logic         [STASH_INDEX_W-1:0]                  stash_rd_index,
    input logic                                              stash_rd_valid,
    input acl_rule_t                                         stash_rd_rule,
    input stash_entry_t [STASH_ENTRIES-1:0]                  stash_entries,
    input logic         [    ACL_BANKS-1:0]                  update_req,
    input logic         [    ACL_BANKS-1:0]                  update_ack,
    input logic                                              verdict_valid,
    input logic                                              verdict_hit,
    input logic         [    RULE_ID_W-1:0]                  verdict_rule_id,
    input logic         [     ACTION_W-1:0]                  verdict_action
);

  localparam logic [PHASE_W-1:0] UPDATE_PHASE = update_phase(OFS_PROBE);
  localparam int unsigned VERDICT_DELAY = OFS_MERGE - OFS_PROBE;
  localparam int unsigned PORTS = ACL_BANKS + 1;
  localparam int unsigned WAIT_W = $clog2(SLOT_PERIOD + 1);

  logic [VERDICT_DELAY-1:0] probe_history;
  logic [ ACL_TUPLES/2-1:0] pair_v6_1;
  logic [ ACL_TUPLES/2-1:0] pair_v6_2;
  logic [ ACL_TUPLES/2-1:0] pair_v6_3;
  logic [ ACL_TUPLES/2-1:0] pair_settled;

  // Check pairs only when the family held since the probe was hashed, because a mask write
  // on an empty tuple may change it under lookups in flight
  always_ff @(posedge clk) begin
    pair_v6_1 <= pair_v6;
    pair_v6_2 <= pair_v6_1;
    pair_v6_3 <= pair_v6_2;
  end

  assign pair_settled = pair_v6 & pair_v6_1 & pair_v6_2 & pair_v6_3;

  // Lookups stay out of the update cycle and the sweep
  assert property (@(posedge clk) disable iff (!rst_n) probe_valid |-> phase != UPDATE_PHASE)
  else $error("ACL probe in the update cycle");

  assert property (@(posedge clk) disable iff (!rst_n) probe_valid |-> !sweep)
  else $error("ACL probe during the sweep");

  // Stash writes are granted exactly in the update cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_ack == (stash_req && phase == UPDATE_PHASE && !sweep))
  else $error("stash ack outside the update cycle or missing in it");

  assert property (@(posedge clk) disable iff (!rst_n)
      stash_req && !stash_ack |=> stash_req && $stable(
      stash_index
  ) && $stable(
      stash_entry
  ))
  else $error("stash request changed or dropped before ack");

  // The stash compare one cycle after the probe relies on this
  assert property (@(posedge clk) disable iff (!rst_n) stash_ack |-> !probe_valid)
  else $error("stash write at the end of a probe cycle");

  // A stash read made outside reset answers in the next cycle with the rule the entry held when
  // it was named
  acl_rule_t stash_named_rule;

  assign stash_named_rule = stash_entries[stash_rd_index].rule;

  a_stash_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n) stash_rd_valid == $past(
      stash_rd_req && rst_n
  ))
  else $error("stash read answer not one cycle after its request");

  a_stash_read_rule :
  assert property (@(posedge clk) disable iff (!rst_n) stash_rd_req |=> stash_rd_rule == $past(
      stash_named_rule
  ))
  else $error("stash read returned another rule");

  // Count the cycles each bank port and the stash port has waited outside the sweep
  logic [PORTS-1:0]             port_req;
  logic [PORTS-1:0]             port_ack;
  logic [PORTS-1:0][WAIT_W-1:0] port_wait_q;

  assign port_req = {stash_req, update_req};
  assign port_ack = {stash_ack, update_ack};

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (!rst_n || sweep || !port_req[port] || port_ack[port]) begin
        port_wait_q[port] <= '0;
      end else begin
        port_wait_q[port] <= port_wait_q[port] + 1'b1;
      end
    end
  end

  // Every update request is granted within six cycles, one slot period
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    a_grant_wait :
    assert property (@(posedge clk) !rst_n || !port_req[port] || port_ack[port] ||
        (port_wait_q[port] < WAIT_W'(SLOT_PERIOD - 1)));
  end

  // IPv6 pairs share their rows and claim the odd tuple
  for (genvar pair = 0; pair < ACL_TUPLES / 2; pair++) begin : g_pair
    assert property (@(posedge clk) disable iff (!rst_n)
        probe_valid && pair_settled[pair] |-> !tuple_active[2*pair+1])
    else $error("claimed IPv6 partner tuple active");

    for (genvar way = 0; way < ACL_WAYS; way++) begin : g_way
      localparam int unsigned LOW_BANK = 2 * ACL_WAYS * pair + way;
      localparam int unsigned HIGH_BANK = LOW_BANK + ACL_WAYS;

      assert property (@(posedge clk) disable iff (!rst_n)
          probe_valid && pair_settled[pair] && tuple_active[2*pair]
          |-> bucket[LOW_BANK] == bucket[HIGH_BANK])
      else $error("IPv6 pair buckets differ");
    end
  end

  // Track probes to the merge cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_history <= '0;
    end else begin
      probe_history <= {probe_history[VERDICT_DELAY-2:0], probe_valid};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid == probe_history[VERDICT_DELAY-1])
  else $error("verdict not in the merge cycle of its probe");

  // A miss carries zero fields
  assert property (@(posedge clk) disable iff (!rst_n) verdict_hit |-> verdict_valid)
  else $error("verdict hit without valid");

  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && !verdict_hit |-> verdict_rule_id == '0 && verdict_action == '0)
  else $error("verdict miss with nonzero rule or action");

endmodule

bind fhd_acl fhd_acl_chk u_acl_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .phase          (slot.phase),
    .sweep          (slot.sweep),
    .pair_v6        (pair_v6),
    .probe_valid    (probe.valid),
    .tuple_active   (probe.tuple_active),
    .bucket         (probe.bucket),
    .stash_req      (stash.wr_req),
    .stash_index    (stash.wr_index),
    .stash_entry    (stash.wr_entry),
    .stash_ack      (stash.wr_ack),
    .stash_rd_req   (stash.rd_req),
    .stash_rd_index (stash.rd_index),
    .stash_rd_valid (stash.rd_valid),
    .stash_rd_rule  (stash.rd_rule),
    .stash_entries  (stash.entries),
    .update_req     (update_req),
    .update_ack     (update_ack),
    .verdict_valid  (verdict.valid),
    .verdict_hit    (verdict.hit),
    .verdict_rule_id(verdict.rule_id),
    .verdict_action (verdict.action)
);

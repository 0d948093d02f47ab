// Result unit checks

module fhd_res_chk
  import fhd_pkg::*;
(
    // Whole buses come in, and only some of their fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  host_valid,
    input logic                                  best_valid,
    input logic                                  compare_valid,
    input logic                                  merge_valid,
    input logic                                  trie_hit,
    input logic                                  result_read,
    input logic                                  verdict_valid,
    input logic       [HOST_WAYS*HOST_SLOTS-1:0] slot_match,
    input host_slot_t [HOST_WAYS*HOST_SLOTS-1:0] candidate,
    input logic                                  res_valid,
    input result_t                               result
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned TRACK_DEPTH = LOOKUP_LATENCY - OFS_PROBE;

  logic [TRACK_DEPTH-1:0] probed;
  logic                   matches_agree;
  logic [ LAT_RESULT-1:0] reads;

  // Track host probes to the output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probed <= '0;
    end else begin
      probed <= {probed[TRACK_DEPTH-2:0], host_valid};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) compare_valid == probed[LAT_HOST-1])
  else $error("host compare not the host latency after the probe");

  assert property (@(posedge clk) disable iff (!rst_n) best_valid == probed[OFS_RESULT-OFS_PROBE-1])
  else $error("best valid out of step with the host probe");

  assert property (@(posedge clk) disable iff (!rst_n) merge_valid == probed[OFS_MERGE-OFS_PROBE-1])
  else $error("host result out of step with the merge");

  // Check the result word meets its lookup at the merge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads <= '0;
    end else begin
      reads <= {reads[LAT_RESULT-2:0], result_read};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) trie_hit == reads[LAT_RESULT-1])
  else $error("result word not the result latency after its read");

  assert property (@(posedge clk) disable iff (!rst_n) trie_hit |-> merge_valid)
  else $error("result word outside the merge cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid == probed[OFS_MERGE-OFS_PROBE-1])
  else $error("verdict valid out of step with the host probe");

  assert property (@(posedge clk) disable iff (!rst_n) res_valid == probed[TRACK_DEPTH-1])
  else $error("result valid out of step with the host probe");

  // Compare the next hops of all matching host slots
  // A cuckoo move briefly holds a route in both of its buckets, so several matches are legal as long
  // as they agree.
  always_comb begin
    matches_agree = 1'b1;
    for (int c = 0; c < HOST_WAYS * HOST_SLOTS; c++) begin
      for (int d = c + 1; d < HOST_WAYS * HOST_SLOTS; d++) begin
        if (slot_match[c] && slot_match[d] && candidate[c].next_hop != candidate[d].next_hop) begin
          matches_agree = 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) matches_agree)
  else $error("host slots matching one key disagree on the next hop");

  // Check result field rules
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && result.host_hit |-> result.route_hit)
  else $error("host hit without route hit");

  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !result.route_hit |-> result.next_hop == '0)
  else $error("next hop set on a route miss");

  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !result.acl_hit |-> result.acl_action == '0 && result.acl_rule == '0)
  else $error("ACL fields set on an ACL miss");

endmodule

bind fhd_res fhd_res_chk u_res_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .host_valid   (host.valid),
    .best_valid   (best.valid),
    .compare_valid(u_host.compare_valid),
    .merge_valid  (merge_valid),
    .trie_hit     (trie_hit),
    .result_read  (result_read),
    .verdict_valid(verdict.valid),
    .slot_match   (u_host.slot_match),
    .candidate    (u_host.candidate),
    .res_valid    (res_valid),
    .result       (result)
);

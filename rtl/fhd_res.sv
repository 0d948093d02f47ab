// Result read and host merge

module fhd_res
  import fhd_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
           fhd_slot_if.unit   slot,
           fhd_host_if.res    host,
           fhd_best_if.res    best,
           fhd_acl_out_if.res verdict,
           fhd_bank_if.bank   result_port,
           fhd_bank_if.bank   host_port  [HOST_WAYS],
    output logic              res_valid,
    output result_t           result
);

  localparam int unsigned RESULT_SEED = 307;

  logic                     merge_valid;
  logic    [     TAG_W-1:0] merge_tag;
  logic                     host_hit;
  logic    [NEXT_HOP_W-1:0] host_next_hop;
  logic                     result_read;
  logic    [  RESULT_W-1:0] result_word;
  logic                     trie_hit_37;
  logic                     trie_hit_38;
  logic    [  RESULT_W-1:0] trie_next_hop_38;
  logic                     valid_39;
  logic                     valid_40;
  result_t                  merged_39;
  result_t                  result_next;

  // Probe the host table
  fhd_res_host u_host (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (slot),
      .host          (host),
      .host_port     (host_port),
      .merge_valid   (merge_valid),
      .merge_tag     (merge_tag),
      .merge_hit     (host_hit),
      .merge_next_hop(host_next_hop)
  );

  // Read the result bank
  assign result_read = best.valid && best.hit;

  fhd_bank #(
      .ROWS       (RESULT_ROWS),
      .WIDTH      (RESULT_W),
      .PORT_ADDR_W(RESULT_ADDR_W),
      .OFFSET     (OFS_RESULT),
      .SWEPT      (1'b0),
      .SEED       (RESULT_SEED)
  ) u_result (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot       (slot),
      .lookup_en  (result_read),
      .lookup_addr(best.ptr),
      .rdata      (result_word),
      .port       (result_port)
  );

  // Register the result word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trie_hit_37 <= 1'b0;
      trie_hit_38 <= 1'b0;
    end else begin
      trie_hit_37 <= result_read;
      trie_hit_38 <= trie_hit_37;
    end
  end

  always_ff @(posedge clk) begin
    if (trie_hit_37) begin
      trie_next_hop_38 <= result_word;
    end
  end

  // Let a host hit override the trie
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_39 <= 1'b0;
    end else begin
      valid_39 <= merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid) begin
      merged_39.tag        <= merge_tag;
      merged_39.route_hit  <= trie_hit_38 || host_hit;
      merged_39.host_hit   <= host_hit;
      merged_39.next_hop   <= host_hit ? host_next_hop : (trie_hit_38 ? trie_next_hop_38 : '0);
      merged_39.acl_hit    <= verdict.valid && verdict.hit;
      merged_39.acl_action <= verdict.action;
      merged_39.acl_rule   <= verdict.rule_id;
    end
  end

  // Clear the ACL fields on a miss
  always_comb begin
    result_next = merged_39;
    if (!merged_39.acl_hit) begin
      result_next.acl_action = '0;
      result_next.acl_rule   = '0;
    end
  end

  // Load the output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_40 <= 1'b0;
    end else begin
      valid_40 <= valid_39;
    end
  end

  // Hold the result port quiet from the first cycle of a reset
  assign res_valid = valid_40 && rst_n;

  always_ff @(posedge clk) begin
    if (valid_39) begin
      result <= result_next;
    end
  end

endmodule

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
  localparam int unsigned OUTPUT_STAGES = 2;

  if (OFS_MERGE != OFS_RESULT + LAT_RESULT || MERGE_CYCLES != OUTPUT_STAGES) begin : g_offset_check
    $error(
        "fhd_res: merge offset %0d must meet the result read data and leave two cycles", OFS_MERGE
    );
  end

  logic                     merge_valid;
  logic    [     TAG_W-1:0] merge_tag;
  logic                     host_hit;
  logic    [NEXT_HOP_W-1:0] host_next_hop;
  logic                     result_read;
  logic    [  RESULT_W-1:0] result_word;
  logic    [LAT_RESULT-1:0] read_pending;
  logic                     trie_hit;
  logic                     merged_valid;
  logic                     out_valid;
  result_t                  merged;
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
      .LATENCY    (LAT_RESULT),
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

  // Follow each result read to its registered data at the merge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= '0;
    end else begin
      read_pending <= {read_pending[LAT_RESULT-2:0], result_read};
    end
  end

  assign trie_hit = read_pending[LAT_RESULT-1];

  // Let a host hit override the trie
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merged_valid <= 1'b0;
    end else begin
      merged_valid <= merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid) begin
      merged.tag        <= merge_tag;
      merged.route_hit  <= trie_hit || host_hit;
      merged.host_hit   <= host_hit;
      merged.next_hop   <= host_hit ? host_next_hop : (trie_hit ? result_word : '0);
      merged.acl_hit    <= verdict.valid && verdict.hit;
      merged.acl_action <= verdict.action;
      merged.acl_rule   <= verdict.rule_id;
    end
  end

  // Clear the ACL fields on a miss
  always_comb begin
    result_next = merged;
    if (!merged.acl_hit) begin
      result_next.acl_action = '0;
      result_next.acl_rule   = '0;
    end
  end

  // Load the output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= merged_valid;
    end
  end

  // Hold the result port quiet from the first cycle of a reset
  assign res_valid = out_valid && rst_n;

  always_ff @(posedge clk) begin
    if (merged_valid) begin
      result <= result_next;
    end
  end

endmodule

// Host table probe and delay to the merge

module fhd_res_host
  import fhd_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
           fhd_slot_if.unit                  slot,
           fhd_host_if.res                   host,
           fhd_bank_if.bank                  host_port     [HOST_WAYS],
    output logic                             merge_valid,
    output logic            [     TAG_W-1:0] merge_tag,
    output logic                             merge_hit,
    output logic            [NEXT_HOP_W-1:0] merge_next_hop
);

  localparam int unsigned CANDIDATES = HOST_WAYS * HOST_SLOTS;
  localparam int unsigned LINE_DEPTH = OFS_MERGE - OFS_PROBE - LAT_HOST;
  localparam int unsigned WAY_SEED[HOST_WAYS] = '{311, 313};

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic                  hit;
    logic [NEXT_HOP_W-1:0] next_hop;
  } host_result_t;

  logic                                          lookup_en;
  logic         [ HOST_WAYS-1:0][HOST_ROW_W-1:0] row_word;
  host_row_t    [ HOST_WAYS-1:0]                 row;
  logic         [  LAT_HOST-1:0]                 probe_valid;
  logic         [  LAT_HOST-1:0]                 probe_read;
  logic         [  LAT_HOST-1:0][     TAG_W-1:0] probe_tag;
  logic         [  LAT_HOST-1:0][     VRF_W-1:0] probe_vrf;
  logic         [  LAT_HOST-1:0][    ADDR_W-1:0] probe_addr;
  logic                                          compare_valid;
  logic                                          compare_read;
  host_slot_t   [CANDIDATES-1:0]                 candidate;
  logic         [CANDIDATES-1:0]                 slot_match;
  host_result_t                                  probe_result;
  logic         [LINE_DEPTH-1:0]                 line_valid;
  host_result_t [LINE_DEPTH-1:0]                 line_data;

  assign lookup_en = host.valid && host.enable;

  // Read both ways
  for (genvar w = 0; w < HOST_WAYS; w++) begin : g_way
    fhd_bank #(
        .ROWS       (HOST_ROWS),
        .WIDTH      (HOST_ROW_W),
        .PORT_ADDR_W(HOST_INDEX_W),
        .OFFSET     (OFS_PROBE),
        .LATENCY    (LAT_HOST),
        .SWEPT      (1'b1),
        .SEED       (WAY_SEED[w])
    ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .slot       (slot),
        .lookup_en  (lookup_en),
        .lookup_addr(host.bucket[w]),
        .rdata      (row_word[w]),
        .port       (host_port[w])
    );
  end

  // Hold the probe until its rows arrive
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_valid <= '0;
      probe_read  <= '0;
    end else begin
      probe_valid <= {probe_valid[LAT_HOST-2:0], host.valid};
      probe_read  <= {probe_read[LAT_HOST-2:0], lookup_en};
    end
  end

  always_ff @(posedge clk) begin
    probe_tag  <= {probe_tag[LAT_HOST-2:0], host.tag};
    probe_vrf  <= {probe_vrf[LAT_HOST-2:0], host.vrf};
    probe_addr <= {probe_addr[LAT_HOST-2:0], host.addr};
  end

  assign compare_valid = probe_valid[LAT_HOST-1];
  assign compare_read  = probe_read[LAT_HOST-1];

  // Compare every slot of both rows
  always_comb begin
    for (int w = 0; w < HOST_WAYS; w++) begin
      row[w] = host_row_t'(row_word[w]);
      for (int s = 0; s < HOST_SLOTS; s++) begin
        candidate[w*HOST_SLOTS+s] = row[w][s];
      end
    end
    for (int c = 0; c < CANDIDATES; c++) begin
      slot_match[c] = compare_read && candidate[c].valid &&
          (candidate[c].vrf == probe_vrf[LAT_HOST-1]) &&
          (candidate[c].addr == probe_addr[LAT_HOST-1]);
    end
  end

  // Take the lowest way, then the lowest slot
  always_comb begin
    probe_result.tag = probe_tag[LAT_HOST-1];
    probe_result.hit = |slot_match;
    probe_result.next_hop = '0;
    for (int c = CANDIDATES - 1; c >= 0; c--) begin
      if (slot_match[c]) begin
        probe_result.next_hop = candidate[c].next_hop;
      end
    end
  end

  // Delay to the merge stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= '0;
    end else begin
      line_valid <= {line_valid[LINE_DEPTH-2:0], compare_valid};
    end
  end

  always_ff @(posedge clk) begin
    line_data <= {line_data[LINE_DEPTH-2:0], probe_result};
  end

  assign merge_valid    = line_valid[LINE_DEPTH-1];
  assign merge_tag      = line_data[LINE_DEPTH-1].tag;
  assign merge_hit      = line_data[LINE_DEPTH-1].hit;
  assign merge_next_hop = line_data[LINE_DEPTH-1].next_hop;

endmodule

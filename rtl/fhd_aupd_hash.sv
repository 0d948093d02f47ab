// Two-way H3 bucket hash

module fhd_aupd_hash
  import fhd_pkg::*;
#(
    parameter int unsigned IN_W = ACL_KEY_W,
    parameter int unsigned INDEX_W = ACL_INDEX_W,
    parameter int unsigned SHIFT = ACL_BUCKET_SHIFT,
    parameter logic [HASH_W-1:0][IN_W-1:0] WAY0 = '0,
    parameter logic [HASH_W-1:0][IN_W-1:0] WAY1 = '0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic [IN_W-1:0]              in_data,
    output logic                         out_valid,
    output logic [     1:0][INDEX_W-1:0] bucket
);

  localparam int unsigned WAYS = 2;
  localparam int unsigned SCALED_W = HASH_W + 3;

  logic [WAYS-1:0][HASH_W-1:0] hash_d;
  logic [WAYS-1:0][HASH_W-1:0] hash_q;
  logic                        hash_valid_q;

  // Fold the input through each matrix column
  always_comb begin
    for (int unsigned j = 0; j < HASH_W; j++) begin
      hash_d[0][j] = ^(in_data & WAY0[j]);
      hash_d[1][j] = ^(in_data & WAY1[j]);
    end
  end

  always_ff @(posedge clk) begin
    hash_q <= hash_d;
  end

  // Scale to the row count with a shift and add
  for (genvar way = 0; way < WAYS; way++) begin : g_way
    logic [SCALED_W-1:0] scaled;

    assign scaled = (SCALED_W'(hash_q[way]) << 2) + SCALED_W'(hash_q[way]);

    always_ff @(posedge clk) begin
      bucket[way] <= INDEX_W'(scaled >> SHIFT);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hash_valid_q <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      hash_valid_q <= in_valid;
      out_valid <= hash_valid_q;
    end
  end

endmodule

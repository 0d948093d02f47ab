// H3 hash to bucket row

module fhd_h3_fold
  import fhd_pkg::*;
#(
    parameter int unsigned IN_W = ACL_KEY_W,
    parameter int unsigned INDEX_W = ACL_INDEX_W,
    parameter int unsigned SHIFT = ACL_BUCKET_SHIFT,
    parameter logic [HASH_W-1:0][IN_W-1:0] MATRIX = '0
) (
    input  logic               clk,
    input  logic               fold_en,
    input  logic [   IN_W-1:0] value,
    input  logic               scale_en,
    output logic [INDEX_W-1:0] bucket
);

  // The multiplier is one more than a power of two, so the scaling is one shift and one add
  localparam int unsigned MULTIPLIER_SHIFT = $clog2(BUCKET_MULTIPLIER - 1);
  localparam int unsigned SCALED_W = HASH_W + $clog2(BUCKET_MULTIPLIER);

  if (BUCKET_MULTIPLIER != (1 << MULTIPLIER_SHIFT) + 1) begin : g_multiplier_check
    $error("fhd_h3_fold: bucket multiplier %0d is not a power of two plus one", BUCKET_MULTIPLIER);
  end

  if (SCALED_W - SHIFT > INDEX_W) begin : g_index_check
    $error("fhd_h3_fold: %0d row bits do not fit a %0d-bit index", SCALED_W - SHIFT, INDEX_W);
  end

  logic [  HASH_W-1:0] hash_d;
  logic [  HASH_W-1:0] hash_q;
  logic [SCALED_W-1:0] scaled;

  // Fold the input through each matrix column
  always_comb begin
    for (int unsigned j = 0; j < HASH_W; j++) begin
      hash_d[j] = ^(value & MATRIX[j]);
    end
  end

  always_ff @(posedge clk) begin
    if (fold_en) begin
      hash_q <= hash_d;
    end
  end

  // Scale by the multiplier and keep the row bits
  assign scaled = (SCALED_W'(hash_q) << MULTIPLIER_SHIFT) + SCALED_W'(hash_q);

  always_ff @(posedge clk) begin
    if (scale_en) begin
      bucket <= INDEX_W'(scaled >> SHIFT);
    end
  end

endmodule

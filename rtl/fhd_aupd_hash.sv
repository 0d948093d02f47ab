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

  typedef logic [HASH_W-1:0][IN_W-1:0] matrix_t;

  localparam matrix_t WAY_MATRIX[WAYS] = '{WAY0, WAY1};

  logic hash_valid_q;

  // Fold and scale each way, loading every cycle
  for (genvar way = 0; way < WAYS; way++) begin : g_way
    fhd_h3_fold #(
        .IN_W   (IN_W),
        .INDEX_W(INDEX_W),
        .SHIFT  (SHIFT),
        .MATRIX (WAY_MATRIX[way])
    ) u_fold (
        .clk     (clk),
        .fold_en (1'b1),
        .value   (in_data),
        .scale_en(1'b1),
        .bucket  (bucket[way])
    );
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

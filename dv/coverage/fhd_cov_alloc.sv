// Size class cover points on the allocator link

module fhd_cov_alloc
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    req,
    input block_op_e               op,
    input logic      [ POOL_W-1:0] pool,
    input logic      [CLASS_W-1:0] size_class,
    input logic                    ack,
    input logic                    granted,
    input logic                    from_reserve
);

  // Taken and freed blocks by size class, node pools apart from the result pool
  covergroup cg_alloc with function sample (logic result, logic freed, logic [CLASS_W-1:0] size);
    cp_node_taken: coverpoint size iff (!result && !freed) {bins size_class[] = {[0 : 18]};}
    cp_node_freed: coverpoint size iff (!result && freed) {bins size_class[] = {[0 : 18]};}
    cp_result_taken: coverpoint size iff (result && !freed) {bins size_class[] = {[0 : 21]};}
    cp_result_freed: coverpoint size iff (result && freed) {bins size_class[] = {[0 : 21]};}
  endgroup

  // Requests by pool and operation
  covergroup cg_alloc_op with function sample (logic [POOL_W-1:0] pool_index, logic [2:0] kind);
    cp_pool_taken: coverpoint pool_index iff (kind == 3'd0) {bins pool[] = {[0 : 11]};}
    cp_pool_freed: coverpoint pool_index iff (kind == 3'd1 || kind == 3'd2) {
      bins pool[] = {[0 : 11]};
    }
    cp_op: coverpoint kind {
      bins take = {0}; bins defer = {2}; bins check = {3}; bins take_reserve = {5};
    }
  endgroup

  cg_alloc alloc_cov = new();
  cg_alloc_op alloc_op_cov = new();

  // Sample each acknowledged request
  always @(posedge clk) begin
    if (rst_n && req && ack) begin
      logic [2:0] kind;
      kind = {1'b0, op};
      if (op == BLOCK_TAKE && !granted) kind = 3'd4;
      if (op == BLOCK_TAKE && granted && from_reserve) kind = 3'd5;
      alloc_op_cov.sample(pool, kind);
      if (op == BLOCK_TAKE && granted)
        alloc_cov.sample(pool == POOL_W'(POOL_RESULT), 1'b0, size_class);
      if (op == BLOCK_FREE || op == BLOCK_DEFER)
        alloc_cov.sample(pool == POOL_W'(POOL_RESULT), 1'b1, size_class);
    end
  end

endmodule

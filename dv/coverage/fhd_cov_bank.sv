// Update port wait cover points

module fhd_cov_bank (
    input logic clk,
    input logic rst_n,
    input logic sweep,
    input logic req,
    input logic ack
);

  covergroup cg_bank_wait with function sample (int unsigned cycles);
    cp_wait: coverpoint cycles {bins cycles[] = {[0 : 5]};}
  endgroup

  cg_bank_wait wait_cov = new();
  int unsigned waited;

  // Count cycles from request to grant outside the sweep
  always @(posedge clk) begin
    if (!rst_n || sweep || !req || ack) begin
      waited <= 0;
    end else begin
      waited <= waited + 1;
    end
    if (rst_n && !sweep && req && ack) wait_cov.sample(waited);
  end

endmodule

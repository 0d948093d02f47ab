// Simulation model of the ASAP7 fakeram7_256x256 macro

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  reg     [255:0] mem   [0:255];
  reg     [255:0] word;
  integer         row;
  integer         part;
  integer         state;

  // Write, or read with one cycle of latency
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      mem[addr_in] <= wd_in;
      rd_out <= {256{1'bx}};
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      rd_out <= {256{1'bx}};
    end
  end

  // Fill with seeded random words, because no table may rely on a cleared RAM
  initial begin
    state = 0;
    if (!$value$plusargs("ram_seed=%d", state)) begin
      state = 0;
    end
    state = state ^ 256256;
    for (row = 0; row < 256; row = row + 1) begin
      for (part = 0; part < 8; part = part + 1) begin
        word[part*32+:32] = $random(state);
      end
      mem[row] = word[255:0];
    end
  end

endmodule

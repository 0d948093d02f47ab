// Simulation model of the ASAP7 fakeram7_2048x39 macro

module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  reg     [38:0] mem   [0:2047];
  reg     [63:0] word;
  integer        row;
  integer        part;
  integer        state;

  // Write, or read with one cycle of latency
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      mem[addr_in] <= wd_in;
      rd_out <= {39{1'bx}};
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      rd_out <= {39{1'bx}};
    end
  end

  // Fill with seeded random words, because no table may rely on a cleared RAM
  initial begin
    state = 0;
    if (!$value$plusargs("ram_seed=%d", state)) begin
      state = 0;
    end
    state = state ^ 204839;
    for (row = 0; row < 2048; row = row + 1) begin
      for (part = 0; part < 2; part = part + 1) begin
        word[part*32+:32] = $random(state);
      end
      mem[row] = word[38:0];
    end
  end

endmodule

// Simulation model of the ASAP7 fakeregfile_32x46 macro

module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output reg  [45:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wmask_in,
    input  wire [45:0] wdata_in
);

  reg     [45:0] mem   [0:31];
  reg     [63:0] word;
  integer        row;
  integer        part;
  integer        state;

  // Read with one cycle of latency. A row written in the same cycle reads back its old word.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {46{1'bx}};
    end
  end

  // Write the bits that the mask selects
  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Fill with seeded random words, because nothing may rely on a cleared register file
  initial begin
    state = 0;
    if (!$value$plusargs("ram_seed=%d", state)) begin
      state = 0;
    end
    state = state ^ 32146;
    for (row = 0; row < 32; row = row + 1) begin
      for (part = 0; part < 2; part = part + 1) begin
        word[part*32+:32] = $random(state);
      end
      mem[row] = word[45:0];
    end
  end

endmodule

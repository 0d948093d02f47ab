// List head and reserve register file

module fhd_alloc_regfile #(
    parameter int unsigned ROWS = 19,
    parameter int unsigned WIDTH = 20,
    localparam int unsigned ROW_ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                  clk,
    input  logic [ROW_ADDR_W-1:0] raddr,
    output logic [     WIDTH-1:0] rdata,
    input  logic                  we,
    input  logic [ROW_ADDR_W-1:0] waddr,
    input  logic [     WIDTH-1:0] wmask,
    input  logic [     WIDTH-1:0] wdata
);

  // ASAP7 fakeregfile_32x46, one read and one write port with a bit mask
  localparam int unsigned MACRO_ROWS = 32;
  localparam int unsigned MACRO_WIDTH = 46;

`ifdef SYNTHESIS
  localparam int unsigned MACRO_ADDR_W = 5;
`ifndef FHD_FLOP_REGFILES
  // Arrays of a few words stay in flip-flops
  localparam int unsigned MIN_MACRO_BITS = 64;
  localparam bit MACRO = (ROWS * WIDTH > MIN_MACRO_BITS);
`else
  localparam bit MACRO = 1'b0;
`endif
`else
  localparam bit MACRO = 1'b0;
`endif

  if (ROWS > MACRO_ROWS || WIDTH > MACRO_WIDTH) begin : g_size_check
    $error(
        "fhd_alloc_regfile: %0d rows of %0d bits do not fit one register file macro", ROWS, WIDTH
    );
  end

  // Flip-flop array, and the simulation model. A read returns the row addressed in the cycle
  // before, as the macro does, and a row written in that cycle reads back its old contents.
  if (!MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[ROWS];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= (mem[waddr] & ~wmask) | (wdata & wmask);
      end
    end

    always_ff @(posedge clk) begin
      rdata <= mem[raddr];
    end

`ifndef SYNTHESIS
    // Fill with seeded words of its own generator, because nothing may rely on a cleared
    // register file and the testbench's random sequence must not depend on the fill
    initial begin
      int unsigned state;
      int unsigned run_seed;
      run_seed = 0;
      void'($value$plusargs("ram_seed=%d", run_seed));
      state = (run_seed * 32'h85eb_ca6b) ^ 32'h6a09_e667;
      for (int unsigned row = 0; row < ROWS; row++) begin
        for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
          state ^= state << 13;
          state ^= state >> 17;
          state ^= state << 5;
          mem[row][bit_index] = state[0];
        end
      end
    end
`endif
  end

`ifdef SYNTHESIS
  if (MACRO) begin : g_macro
    logic [MACRO_WIDTH-1:0] macro_rdata;

    fakeregfile_32x46 u_macro (
        .rclk(clk),
        .wclk(clk),
        .ren_in(1'b1),
        .raddr_in(MACRO_ADDR_W'(raddr)),
        .rdata_out(macro_rdata),
        .wen_in(we),
        .waddr_in(MACRO_ADDR_W'(waddr)),
        .wmask_in(MACRO_WIDTH'(wmask)),
        .wdata_in(MACRO_WIDTH'(wdata))
    );

    assign rdata = macro_rdata[WIDTH-1:0];
  end
`endif

endmodule

// Single-port RAM wrapper

module fhd_ram_sp #(
    parameter int unsigned ROWS = 1024,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned SEED = 1,
    localparam int unsigned ROW_ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ROW_ADDR_W-1:0] addr,
    input  logic [WIDTH-1:0]  wdata,
    output logic [WIDTH-1:0]  rdata
);

`ifdef SYNTHESIS
  localparam int unsigned BITS = ROWS * WIDTH;
  localparam int unsigned MACRO_MAX_BITS = 4096;

  if (BITS <= MACRO_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem[ROWS];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end
        rdata <= mem[addr];
      end
    end
  end else begin : g_macros
    // Shallow memories use 256-row tiles, deep ones 2048-row tiles
    localparam bit SHALLOW = (ROWS <= 512);
    localparam int unsigned TILE_ROWS = SHALLOW ? 256 : 2048;
    localparam int unsigned TILE_WIDTH = SHALLOW ? 256 : 39;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_ROWS);
    localparam int unsigned DEPTH_TILES = (ROWS + TILE_ROWS - 1) / TILE_ROWS;
    localparam int unsigned WIDTH_TILES = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned PADDED_W = WIDTH_TILES * TILE_WIDTH;
    localparam int unsigned SELECT_W = (DEPTH_TILES > 1) ? $clog2(DEPTH_TILES) : 1;

    logic [PADDED_W-1:0] wdata_padded;
    logic [DEPTH_TILES-1:0][PADDED_W-1:0] tile_rdata;
    logic [SELECT_W-1:0] select;
    logic [SELECT_W-1:0] select_q;

    assign wdata_padded = PADDED_W'(wdata);
    assign select = (DEPTH_TILES > 1) ? SELECT_W'(addr >> TILE_ADDR_W) : '0;

    always_ff @(posedge clk) begin
      if (en) begin
        select_q <= select;
      end
    end

    for (genvar depth = 0; depth < DEPTH_TILES; depth++) begin : g_depth
      logic tile_en;

      assign tile_en = en && (select == SELECT_W'(depth));

      for (genvar column = 0; column < WIDTH_TILES; column++) begin : g_column
        if (SHALLOW) begin : g_shallow
          fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(tile_en),
              .we_in(we),
              .addr_in(addr[TILE_ADDR_W-1:0]),
              .wd_in(wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(tile_rdata[depth][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_deep
          fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(tile_en),
              .we_in(we),
              .addr_in(addr[TILE_ADDR_W-1:0]),
              .wd_in(wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(tile_rdata[depth][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    assign rdata = tile_rdata[select_q][WIDTH-1:0];
  end
`else
  logic [WIDTH-1:0] mem[ROWS];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end
      rdata <= mem[addr];
    end
  end

  // Fill with seeded random words, because no table may rely on a cleared RAM
  initial begin
    int unsigned state;
    int unsigned run_seed;
    // The fill word is rounded up to whole 32-bit draws and its top bits are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [((WIDTH+31)/32)*32-1:0] word;
    /* verilator lint_on UNUSEDSIGNAL */

    run_seed = 0;
    void'($value$plusargs("ram_seed=%d", run_seed));
    state = (SEED * 32'h9e37_79b9) ^ (run_seed * 32'h85eb_ca6b) ^ 32'h2545_f491;
    if (state == 0) begin
      state = 1;
    end
    for (int unsigned row = 0; row < ROWS; row++) begin
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        state ^= state << 13;
        state ^= state >> 17;
        state ^= state << 5;
        word[bit_index+:32] = state;
      end
      mem[row] = word[WIDTH-1:0];
    end
  end
`endif

endmodule

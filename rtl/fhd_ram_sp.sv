// Single-port RAM wrapper

module fhd_ram_sp
  import fhd_pkg::*;
#(
    parameter int unsigned ROWS = 1024,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned LATENCY = RAM_LATENCY,
    parameter int unsigned SEED = 1,
    localparam int unsigned ROW_ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  en,
    input  logic                  we,
    input  logic [ROW_ADDR_W-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  localparam int unsigned MIN_LATENCY = ram_min_latency(ROWS, WIDTH);
  localparam int unsigned FLOP_LATENCY = 2;
`ifdef SYNTHESIS
  localparam bit MACROS = (ROWS * WIDTH > MACRO_MAX_BITS);
`else
  localparam bit MACROS = 1'b0;
`endif
  localparam int unsigned NATIVE_LATENCY = !MACROS ? FLOP_LATENCY : (ram_groups(
      ROWS
  ) > TILE_GROUP_TILES) ? RAM_DEEP_LATENCY : RAM_LATENCY;
  localparam int unsigned TAIL_STAGES = LATENCY - NATIVE_LATENCY;

  logic [WIDTH-1:0] native_rdata;
  logic [WIDTH-1:0] tail_rdata[TAIL_STAGES+1];

  if (LATENCY < MIN_LATENCY) begin : g_latency_check
    $error(
        "fhd_ram_sp: LATENCY %0d is below the %0d cycles this geometry needs", LATENCY, MIN_LATENCY
    );
  end

  // Flop array, and the simulation model of every size
  if (!MACROS) begin : g_flops
    logic [     WIDTH-1:0] mem     [ROWS];
    logic                  en_q;
    logic                  we_q;
    logic [ROW_ADDR_W-1:0] addr_q;
    logic [     WIDTH-1:0] wdata_q;

    // Register the request, as the tile groups do
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        en_q <= 1'b0;
        we_q <= 1'b0;
      end else begin
        en_q <= en;
        we_q <= en && we;
      end
    end

    always_ff @(posedge clk) begin
      addr_q  <= addr;
      wdata_q <= wdata;
    end

    // Access the array one cycle later, as a tile does
    always_ff @(posedge clk) begin
      if (we_q) begin
        mem[addr_q] <= wdata_q;
      end
    end

    always_ff @(posedge clk) begin
      if (en_q && !we_q) begin
        native_rdata <= mem[addr_q];
      end
    end

`ifndef SYNTHESIS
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
  end

`ifndef SYNTHESIS
  // Testbench access to the simulation model, never used by the design
  function automatic logic [WIDTH-1:0] backdoor_read(input logic [ROW_ADDR_W-1:0] row);
    return g_flops.mem[row];
  endfunction

  function automatic void backdoor_write(input logic [ROW_ADDR_W-1:0] row,
                                         input logic [WIDTH-1:0] word);
    g_flops.mem[row] = word;
  endfunction
`endif

`ifdef SYNTHESIS
  // Tile groups
  if (MACROS) begin : g_macros
    localparam int unsigned TILE_ROWS = ram_tile_rows(ROWS);
    localparam int unsigned TILE_WIDTH = ram_tile_width(ROWS);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_ROWS);
    localparam int unsigned DEPTH_TILES = (ROWS + TILE_ROWS - 1) / TILE_ROWS;
    localparam int unsigned WIDTH_TILES = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned PADDED_W = WIDTH_TILES * TILE_WIDTH;
    localparam int unsigned GROUPS = ram_groups(ROWS);
    localparam int unsigned TILE_SELECT_W = $clog2(TILE_GROUP_TILES);
    localparam int unsigned GROUP_SELECT_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
    localparam bit CROSS_REGISTER = (GROUPS > TILE_GROUP_TILES);
    localparam int unsigned FULL_ADDR_W = TILE_ADDR_W + TILE_SELECT_W + GROUP_SELECT_W;

    logic [   FULL_ADDR_W-1:0]            addr_full;

    logic [      PADDED_W-1:0]            wdata_padded;
    logic [GROUP_SELECT_W-1:0]            group_select;
    logic [ TILE_SELECT_W-1:0]            tile_select;
    logic [        GROUPS-1:0]            group_read_1;
    logic [        GROUPS-1:0]            group_read_2;
    logic [GROUP_SELECT_W-1:0]            group_select_1;
    logic [GROUP_SELECT_W-1:0]            group_select_2;
    logic [GROUP_SELECT_W-1:0]            group_select_3;
    logic [        GROUPS-1:0][WIDTH-1:0] group_rdata;

    assign addr_full = FULL_ADDR_W'(addr);
    assign wdata_padded = PADDED_W'(wdata);
    assign group_select = (GROUPS > 1) ? addr_full[FULL_ADDR_W-1-:GROUP_SELECT_W] : '0;
    assign tile_select = addr_full[TILE_ADDR_W+:TILE_SELECT_W];

    // Track which group answers each read
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        group_read_1 <= '0;
        group_read_2 <= '0;
      end else begin
        for (int unsigned group = 0; group < GROUPS; group++) begin
          group_read_1[group] <= en && !we && (group_select == GROUP_SELECT_W'(group));
        end
        group_read_2 <= group_read_1;
      end
    end

    always_ff @(posedge clk) begin
      group_select_1 <= group_select;
      group_select_2 <= group_select_1;
      group_select_3 <= group_select_2;
    end

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      localparam int unsigned GROUP_TILES = ((group + 1) * TILE_GROUP_TILES <= DEPTH_TILES)
          ? TILE_GROUP_TILES : DEPTH_TILES - group * TILE_GROUP_TILES;

      logic [  WIDTH_TILES-1:0][GROUP_TILES-1:0]                 tile_ce_q;
      logic [  WIDTH_TILES-1:0]                                  tile_we_q;
      logic [  WIDTH_TILES-1:0][TILE_ADDR_W-1:0]                 tile_addr_q;
      logic [  WIDTH_TILES-1:0][ TILE_WIDTH-1:0]                 tile_wdata_q;
      logic [TILE_SELECT_W-1:0]                                  tile_select_1;
      logic [TILE_SELECT_W-1:0]                                  tile_select_2;
      logic [  GROUP_TILES-1:0][WIDTH_TILES-1:0][TILE_WIDTH-1:0] tile_rdata;
      logic [     PADDED_W-1:0]                                  group_mux;

      // Keep one request register copy beside each column of the group
      for (genvar column = 0; column < WIDTH_TILES; column++) begin : g_request
        always_ff @(posedge clk) begin
          if (!rst_n) begin
            tile_ce_q[column] <= '0;
            tile_we_q[column] <= 1'b0;
          end else begin
            for (int unsigned tile = 0; tile < GROUP_TILES; tile++) begin
              tile_ce_q[column][tile] <= en && (group_select == GROUP_SELECT_W'(group))
                  && (tile_select == TILE_SELECT_W'(tile));
            end
            tile_we_q[column] <= we;
          end
        end

        always_ff @(posedge clk) begin
          tile_addr_q[column]  <= addr_full[TILE_ADDR_W-1:0];
          tile_wdata_q[column] <= wdata_padded[column*TILE_WIDTH+:TILE_WIDTH];
        end
      end

      always_ff @(posedge clk) begin
        tile_select_1 <= tile_select;
        tile_select_2 <= tile_select_1;
      end

      // Place the tiles
      for (genvar tile = 0; tile < GROUP_TILES; tile++) begin : g_tile
        for (genvar column = 0; column < WIDTH_TILES; column++) begin : g_column
          if (TILE_ROWS == SHALLOW_TILE_ROWS) begin : g_shallow
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(tile_ce_q[column][tile]),
                .we_in(tile_we_q[column]),
                .addr_in(tile_addr_q[column]),
                .wd_in(tile_wdata_q[column]),
                .rd_out(tile_rdata[tile][column])
            );
          end else begin : g_deep
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(tile_ce_q[column][tile]),
                .we_in(tile_we_q[column]),
                .addr_in(tile_addr_q[column]),
                .wd_in(tile_wdata_q[column]),
                .rd_out(tile_rdata[tile][column])
            );
          end
        end
      end

      // Select and register the group's read data
      assign group_mux = tile_rdata[tile_select_2];

      always_ff @(posedge clk) begin
        if (group_read_2[group]) begin
          group_rdata[group] <= group_mux[WIDTH-1:0];
        end
      end
    end

    // Pick the answering group, registered again where there are many
    if (CROSS_REGISTER) begin : g_cross_register
      logic cross_read;

      // A read flags exactly one group, so their OR marks the read one stage on
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          cross_read <= 1'b0;
        end else begin
          cross_read <= |group_read_2;
        end
      end

      always_ff @(posedge clk) begin
        if (cross_read) begin
          native_rdata <= group_rdata[group_select_3];
        end
      end
    end else begin : g_cross_wire
      assign native_rdata = group_rdata[group_select_3];
    end
  end
`endif

  // Delay read data to the latency the pipeline expects
  assign tail_rdata[0] = native_rdata;

  for (genvar stage = 0; stage < TAIL_STAGES; stage++) begin : g_tail
    always_ff @(posedge clk) begin
      tail_rdata[stage+1] <= tail_rdata[stage];
    end
  end

  assign rdata = tail_rdata[TAIL_STAGES];

endmodule

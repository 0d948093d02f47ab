// Node pool list heads and delete reserve

module fhd_alloc_node_lists
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
#(
    parameter int unsigned POOL = 1,
    parameter int unsigned ROWS = LEVEL_ROWS[1],
    localparam int unsigned LISTS = pool_classes(POOL),
    localparam int unsigned LIST_W = $clog2(LISTS),
    localparam int unsigned RESERVE_CLASSES = reserve_fit_classes(POOL, ROWS),
    localparam int unsigned POOL_ADDR_W = node_addr_w(ROWS)
) (
    input logic clk,
    input logic rst_n,

    // Request in hand
    input  logic [CLASS_W-1:0] size_class,
    input  logic               use_reserve,
    output logic               own_hit,
    output logic               above_hit,
    output logic [ LIST_W-1:0] above_list,
    output logic               reserve_hit,

    // The list in hand and the one for the next cycle, because the register file answers a
    // cycle after its address
    input  logic [     LIST_W-1:0] list,
    input  logic [     LIST_W-1:0] list_next,
    output logic                   head_read_valid,
    output logic [POOL_ADDR_W-1:0] head_read_addr,
    output logic [POOL_ADDR_W-1:0] reserve_read_addr,

    // Head of the list in hand
    input logic                   head_write,
    input logic                   head_write_valid,
    input logic [POOL_ADDR_W-1:0] head_write_addr,

    // Reserve blocks carved after reset, drawn by deletes and refilled by marked blocks
    input  logic                   carve,
    input  logic [    CLASS_W-1:0] carve_class,
    input  logic [POOL_ADDR_W-1:0] carve_base,
    input  logic                   reserve_draw,
    input  logic                   reserve_refill,
    input  logic [    CLASS_W-1:0] refill_class,
    input  logic [POOL_ADDR_W-1:0] refill_base,
    output logic [      LISTS-1:0] reserve_valid
);

  localparam logic [2*POOL_ADDR_W-1:0] HEAD_MASK = {{POOL_ADDR_W{1'b0}}, {POOL_ADDR_W{1'b1}}};

  logic [        LISTS-1:0] head_valid;
  logic [        LISTS-1:0] above_mask;
  logic [2*POOL_ADDR_W-1:0] row_rdata;
  logic                     row_we;
  logic [       LIST_W-1:0] row_waddr;
  logic [2*POOL_ADDR_W-1:0] row_wmask;
  logic [2*POOL_ADDR_W-1:0] row_wdata;

  // Own list, and the smallest non-empty list above it
  always_comb begin
    own_hit = head_valid[size_class];
    above_mask = head_valid & (LISTS'('1) << (32'(size_class) + 1));
    above_hit = (above_mask != '0);
    above_list = '0;
    for (int unsigned index = LISTS; index > 0; index--) begin
      if (above_mask[index-1]) begin
        above_list = LIST_W'(index - 1);
      end
    end
    reserve_hit = use_reserve && reserve_valid[size_class];
  end

  // Each row holds a class's list head in its low half and reserve block in its high half
  always_comb begin
    row_we = head_write;
    row_waddr = list;
    row_wmask = HEAD_MASK;
    row_wdata = {refill_base, head_write_addr};
    if (carve) begin
      row_we = 1'b1;
      row_waddr = LIST_W'(carve_class);
      row_wmask = ~HEAD_MASK;
      row_wdata = {carve_base, head_write_addr};
    end else if (reserve_refill) begin
      row_we = 1'b1;
      row_waddr = LIST_W'(refill_class);
      row_wmask = ~HEAD_MASK;
    end
  end

  fhd_alloc_regfile #(
      .ROWS (LISTS),
      .WIDTH(2 * POOL_ADDR_W)
  ) u_rows (
      .clk  (clk),
      .raddr(list_next),
      .rdata(row_rdata),
      .we   (row_we),
      .waddr(row_waddr),
      .wmask(row_wmask),
      .wdata(row_wdata)
  );

  assign head_read_valid = head_valid[list];
  assign head_read_addr = row_rdata[POOL_ADDR_W-1:0];
  assign reserve_read_addr = row_rdata[2*POOL_ADDR_W-1:POOL_ADDR_W];

  // Only the flags are reset, and a row is read only while its flag is set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= '0;
    end else if (head_write) begin
      head_valid[list] <= head_write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_valid <= LISTS'((LISTS + 1)'((LISTS + 1)'(1) << RESERVE_CLASSES) - 1'b1);
    end else if (reserve_refill) begin
      reserve_valid[refill_class] <= 1'b1;
    end else if (reserve_draw) begin
      reserve_valid[size_class] <= 1'b0;
    end
  end

endmodule

// Allocator unit with flat ports

module fhd_alloc_layout
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Block requests
    input  logic                    alloc_req,
    input  logic [             1:0] alloc_op,
    input  logic [      POOL_W-1:0] alloc_pool,
    input  logic [     CLASS_W-1:0] alloc_size_class,
    input  logic [BLOCK_ADDR_W-1:0] alloc_base,
    input  logic                    alloc_use_reserve,
    input  logic                    alloc_refill,
    input  logic [     CLASS_W-1:0] alloc_refill_class,
    input  logic [       POOLS-1:0] alloc_hold,
    input  logic                    alloc_publish,
    output logic                    alloc_ack,
    output logic                    alloc_granted,
    output logic                    alloc_from_reserve,
    output logic [BLOCK_ADDR_W-1:0] alloc_grant_base,
    output logic                    alloc_defer_room,
    output logic                    alloc_start_room,

    // Tag and link words, one path per pool
    output logic [POOLS-1:0]                   mem_req,
    output logic [POOLS-1:0]                   mem_we,
    output logic [POOLS-1:0][BLOCK_ADDR_W-1:0] mem_addr,
    output logic [POOLS-1:0][ALLOC_WORD_W-1:0] mem_wdata,
    input  logic [POOLS-1:0]                   mem_ack,
    input  logic [POOLS-1:0]                   mem_rvalid,
    input  logic [POOLS-1:0][ALLOC_WORD_W-1:0] mem_rdata,

    // Occupancy
    output logic [POOLS-1:0][POOL_FREE_W-1:0] stat_pool_free
);

  fhd_alloc_if link ();
  fhd_stat_if stat ();

  // Drive the requests
  assign link.req = alloc_req;
  assign link.op = block_op_e'(alloc_op);
  assign link.pool = alloc_pool;
  assign link.size_class = alloc_size_class;
  assign link.base = alloc_base;
  assign link.use_reserve = alloc_use_reserve;
  assign link.refill = alloc_refill;
  assign link.refill_class = alloc_refill_class;
  assign link.hold = alloc_hold;
  assign link.publish = alloc_publish;
  assign alloc_ack = link.ack;
  assign alloc_granted = link.granted;
  assign alloc_from_reserve = link.from_reserve;
  assign alloc_grant_base = link.grant_base;
  assign alloc_defer_room = link.defer_room;
  assign alloc_start_room = link.start_room;

  // Bring out the tag and link word accesses
  assign mem_req = link.mem_req;
  assign mem_we = link.mem_we;
  assign mem_addr = link.mem_addr;
  assign mem_wdata = link.mem_wdata;
  assign link.mem_ack = mem_ack;
  assign link.mem_rvalid = mem_rvalid;
  assign link.mem_rdata = mem_rdata;

  assign stat_pool_free = stat.pool_free;

  fhd_alloc u_alloc (
      .clk  (clk),
      .rst_n(rst_n),
      .link (link),
      .stat (stat)
  );

endmodule

// Block allocation link between the route update engine and the allocator

interface fhd_alloc_if;
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;

  // Block requests
  logic                                         req;
  block_op_e                                    op;
  logic      [POOL_W-1:0]                       pool;
  logic      [CLASS_W-1:0]                      size_class;
  logic      [BLOCK_ADDR_W-1:0]                 base;
  logic                                         use_reserve;
  logic                                         refill;
  logic      [CLASS_W-1:0]                      refill_class;
  logic                                         ack;
  logic                                         granted;
  logic                                         from_reserve;
  logic      [BLOCK_ADDR_W-1:0]                 grant_base;

  // Pools checked for an insert and not yet taken from, which start no release
  logic      [POOLS-1:0]                        hold;

  // Every pool's deferred-free queue can take a block of one command
  logic                                         defer_room;

  // No pool has more than DUE_LIMIT releases due and not done, and the reserve is carved
  logic                                         start_room;

  // Publishing write of the command in hand, which starts the release delay of its blocks
  logic                                         publish;

  // Tag and link words, one path per pool to its bank's update port
  logic      [POOLS-1:0]                        mem_req;
  logic      [POOLS-1:0]                        mem_we;
  logic      [POOLS-1:0][BLOCK_ADDR_W-1:0]      mem_addr;
  logic      [POOLS-1:0][ALLOC_WORD_W-1:0]      mem_wdata;
  logic      [POOLS-1:0]                        mem_ack;
  logic      [POOLS-1:0]                        mem_rvalid;
  logic      [POOLS-1:0][ALLOC_WORD_W-1:0]      mem_rdata;

  modport rupd(
      output req, op, pool, size_class, base, use_reserve, refill, refill_class, publish, hold,
      input ack, granted, from_reserve, grant_base, defer_room, start_room,
      input mem_req, mem_we, mem_addr, mem_wdata,
      output mem_ack, mem_rvalid, mem_rdata
  );
  // Block requests alone, for the part of the route update engine that takes and frees blocks
  modport blocks(
      output req, op, pool, size_class, base, use_reserve, refill, refill_class, publish, hold,
      input ack, granted, from_reserve, grant_base, defer_room, start_room
  );
  modport alloc(
      input req, op, pool, size_class, base, use_reserve, refill, refill_class, publish, hold,
      output ack, granted, from_reserve, grant_base, defer_room, start_room,
      output mem_req, mem_we, mem_addr, mem_wdata,
      input mem_ack, mem_rvalid, mem_rdata
  );
  modport monitor(
      input req, op, pool, size_class, base, use_reserve, refill, refill_class, publish, hold,
      input ack, granted, from_reserve, grant_base, defer_room, start_room,
      input mem_req, mem_we, mem_addr, mem_wdata, mem_ack, mem_rvalid, mem_rdata
  );
endinterface

// Link between the allocator and one of its pools

interface fhd_alloc_pool_if;
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;

  // Block requests of this pool
  logic                         req;
  block_op_e                    op;
  logic      [     CLASS_W-1:0] size_class;
  logic      [BLOCK_ADDR_W-1:0] base;
  logic                         use_reserve;
  logic                         refill;
  logic      [     CLASS_W-1:0] refill_class;
  logic                         hold;
  logic                         ack;
  logic                         granted;
  logic                         from_reserve;
  logic      [BLOCK_ADDR_W-1:0] grant_base;

  // Release timing
  logic      [     STAMP_W-1:0] now;
  logic      [     STAMP_W-1:0] release_stamp;
  logic                         defer_full;
  logic                         start_ok;

  // Tag and link words on the pool's bank
  logic                         mem_req;
  logic                         mem_we;
  logic      [BLOCK_ADDR_W-1:0] mem_addr;
  logic      [ALLOC_WORD_W-1:0] mem_wdata;
  logic                         mem_ack;
  logic                         mem_rvalid;
  logic      [ALLOC_WORD_W-1:0] mem_rdata;

  logic      [ POOL_FREE_W-1:0] free_words;

  modport alloc(
      output req, op, size_class, base, use_reserve, refill, refill_class, hold,
      input ack, granted, from_reserve, grant_base,
      output now, release_stamp,
      input defer_full, start_ok,
      input mem_req, mem_we, mem_addr, mem_wdata,
      output mem_ack, mem_rvalid, mem_rdata,
      input free_words
  );
  modport pool(
      input req, op, size_class, base, use_reserve, refill, refill_class, hold,
      output ack, granted, from_reserve, grant_base,
      input now, release_stamp,
      output defer_full, start_ok,
      output mem_req, mem_we, mem_addr, mem_wdata,
      input mem_ack, mem_rvalid, mem_rdata,
      output free_words
  );
  modport monitor(
      input req, op, size_class, base, use_reserve, refill, refill_class, hold,
      input ack, granted, from_reserve, grant_base,
      input now, release_stamp, defer_full, start_ok,
      input mem_req, mem_we, mem_addr, mem_wdata, mem_ack, mem_rvalid, mem_rdata,
      input free_words
  );
endinterface

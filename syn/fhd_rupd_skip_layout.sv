// Route update skip row split and merge with flat ports

module fhd_rupd_skip_layout
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sequencing
    input  logic [1:0] mode,
    input  logic       read_go,
    input  logic       write_go,
    input  logic       cancel,
    output logic       read_done,
    output logic       write_done,
    output logic       bad_row,

    // Command and walk outcome
    input logic [    TRIE_KEY_W-1:0]                   key,
    input logic [    NEXT_HOP_W-1:0]                   next_hop,
    input logic [       LEVEL_W-1:0]                   prefix_level,
    input logic                                        long_prefix,
    input logic                                        slash48,
    input logic [   INT_INDEX_W-1:0]                   int_index,
    input logic [       LEVEL_W-1:0]                   level,
    input logic [   NODE_ADDR_W-1:0]                   node_addr,
    input logic [ $bits(skip_t)-1:0]                   skip_fields,
    input logic [       LEVEL_W-1:0]                   split_level,
    input logic [$bits(node7_t)-1:0]                   node_cleared,
    input logic                                        above_valid,
    input logic [       LEVEL_W-1:0]                   above_level,
    input logic [   NODE_ADDR_W-1:0]                   above_addr,
    input logic [ $bits(skip_t)-1:0]                   above_fields,
    input logic [       LEVEL_W-1:0]                   survivor_level,
    input logic [   NODE_ADDR_W-1:0]                   survivor_addr,
    input logic [       COUNT_W-1:0]                   survivor_rank,
    input logic [$bits(node7_t)-1:0]                   survivor_cleared,
    input logic                                        survivor_above_valid,
    input logic [       LEVEL_W-1:0]                   survivor_above_level,
    input logic [   NODE_ADDR_W-1:0]                   survivor_above_addr,
    input logic [ $bits(skip_t)-1:0]                   survivor_above_fields,
    input logic [         POOLS-1:0]                   empty_unlink_mask,
    input logic [         POOLS-1:0][BLOCK_ADDR_W-1:0] empty_unlink_base,
    input logic [         POOLS-1:0][     CLASS_W-1:0] empty_unlink_class,
    input logic [         POOLS-1:0][BLOCK_ADDR_W-1:0] block_base,

    // Blocks and publishing write of the skip row work
    output logic [         POOLS-1:0]                   need_mask,
    output logic [        POOL_W-1:0]                   wide_pool,
    output logic [       CLASS_W-1:0]                   wide_class,
    output logic [         POOLS-1:0]                   unlink_mask,
    output logic [         POOLS-1:0][BLOCK_ADDR_W-1:0] unlink_base,
    output logic [         POOLS-1:0][     CLASS_W-1:0] unlink_class,
    output logic [       LEVEL_W-1:0]                   publish_level,
    output logic [   NODE_ADDR_W-1:0]                   publish_addr,
    output logic [$bits(node7_t)-1:0]                   publish_word,

    // Bank access
    output logic                    acc_req,
    output logic                    acc_we,
    output logic [      BANK_W-1:0] acc_bank,
    output logic [BLOCK_ADDR_W-1:0] acc_addr,
    output logic [      WORD_W-1:0] acc_wdata,
    input  logic                    acc_ack,
    input  logic                    acc_rvalid,
    input  logic [      WORD_W-1:0] acc_rdata
);

  fhd_rupd_access_if access ();
  node7_t publish_row;

  // Bring out the bank access
  assign acc_req = access.req;
  assign acc_we = access.we;
  assign acc_bank = access.bank;
  assign acc_addr = access.addr;
  assign acc_wdata = access.wdata;
  assign access.ack = acc_ack;
  assign access.rvalid = acc_rvalid;
  assign access.rdata = acc_rdata;

  fhd_rupd_skip u_skip (
      .clk(clk),
      .rst_n(rst_n),
      .mode(skip_mode_e'(mode)),
      .read_go(read_go),
      .write_go(write_go),
      .cancel(cancel),
      .read_done(read_done),
      .write_done(write_done),
      .key(key),
      .next_hop(next_hop),
      .prefix_level(prefix_level),
      .long_prefix(long_prefix),
      .slash48(slash48),
      .int_index(int_index),
      .level(level),
      .node_addr(node_addr),
      .skip_fields(skip_t'(skip_fields)),
      .split_level(split_level),
      .node_cleared(node7_t'(node_cleared)),
      .above_valid(above_valid),
      .above_level(above_level),
      .above_addr(above_addr),
      .above_fields(skip_t'(above_fields)),
      .survivor_level(survivor_level),
      .survivor_addr(survivor_addr),
      .survivor_rank(survivor_rank),
      .survivor_cleared(node7_t'(survivor_cleared)),
      .survivor_above_valid(survivor_above_valid),
      .survivor_above_level(survivor_above_level),
      .survivor_above_addr(survivor_above_addr),
      .survivor_above_fields(skip_t'(survivor_above_fields)),
      .empty_unlink_mask(empty_unlink_mask),
      .empty_unlink_base(empty_unlink_base),
      .empty_unlink_class(empty_unlink_class),
      .block_base(block_base),
      .need_mask(need_mask),
      .wide_pool(wide_pool),
      .wide_class(wide_class),
      .unlink_mask(unlink_mask),
      .unlink_base(unlink_base),
      .unlink_class(unlink_class),
      .publish_level(publish_level),
      .publish_addr(publish_addr),
      .publish_word(publish_row),
      .bad_row(bad_row),
      .access(access)
  );

  assign publish_word = publish_row;

endmodule

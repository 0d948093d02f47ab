// Route update sequencer with flat ports

module fhd_rupd_seq_layout
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Route command link
    input  logic                       cmd_valid,
    output logic                       cmd_ready,
    input  logic [   $bits(cmd_t)-1:0] cmd_cmd,
    output logic                       cmd_done,
    output logic [$bits(status_e)-1:0] cmd_status,
    output logic [       DETAIL_W-1:0] cmd_detail,
    input  logic                       cmd_fence_open,
    output logic                       cmd_publish,

    // Block plan and progress
    output logic                                 plan_start,
    output logic [        1:0]                   plan_phase,
    output logic                                 plan_delete_command,
    output logic [  POOLS-1:0]                   plan_need_mask,
    output logic [ POOL_W-1:0]                   plan_copy_pool,
    output logic [CLASS_W-1:0]                   plan_copy_class,
    output logic [  POOLS-1:0]                   plan_unlink_mask,
    output logic [  POOLS-1:0][BLOCK_ADDR_W-1:0] plan_unlink_base,
    output logic [  POOLS-1:0][     CLASS_W-1:0] plan_unlink_class,
    output logic                                 plan_publish,
    input  logic                                 plan_busy,
    input  logic                                 plan_refused,
    input  logic [  POOLS-1:0]                   plan_taken_mask,
    input  logic [  POOLS-1:0][BLOCK_ADDR_W-1:0] plan_block_base,
    input  logic [  POOLS-1:0]                   plan_reserve_mask,
    input  logic [  POOLS-1:0][     CLASS_W-1:0] plan_reserve_class,
    input  logic                                 plan_start_room,
    input  logic                                 plan_defer_room,

    // Walk and skip row accesses
    input  logic                    walk_req,
    input  logic [      BANK_W-1:0] walk_bank,
    input  logic [BLOCK_ADDR_W-1:0] walk_addr,
    output logic                    walk_ack,
    output logic                    walk_rvalid,
    output logic [      WORD_W-1:0] walk_rdata,
    input  logic                    skip_req,
    input  logic                    skip_we,
    input  logic [      BANK_W-1:0] skip_bank,
    input  logic [BLOCK_ADDR_W-1:0] skip_addr,
    input  logic [      WORD_W-1:0] skip_wdata,
    output logic                    skip_ack,
    output logic                    skip_rvalid,
    output logic [      WORD_W-1:0] skip_rdata,
    output logic [             2:0] owner,

    // Bank requests
    output logic [BANKS-1:0]                   own_req,
    output logic [BANKS-1:0]                   own_we,
    output logic [BANKS-1:0][BLOCK_ADDR_W-1:0] own_addr,
    output logic [BANKS-1:0][      WORD_W-1:0] own_wdata,
    input  logic [BANKS-1:0]                   own_ack,
    input  logic [BANKS-1:0]                   own_rvalid,
    input  logic [BANKS-1:0][      WORD_W-1:0] bank_rdata,

    // Walk
    output logic                                        walk_start,
    output logic                                        family,
    output logic [         VRF_W-1:0]                   vrf,
    output logic [    TRIE_KEY_W-1:0]                   key,
    output logic [      LENGTH_W-1:0]                   length,
    output logic [    NEXT_HOP_W-1:0]                   next_hop,
    input  logic                                        walk_done,
    input  logic [       LEVEL_W-1:0]                   prefix_level,
    input  logic                                        long_prefix,
    input  logic                                        slash48,
    input  logic [   INT_INDEX_W-1:0]                   int_index,
    input  logic                                        root_found,
    input  logic [       LEVEL_W-1:0]                   level,
    input  logic [   NODE_ADDR_W-1:0]                   node_addr,
    input  logic [  CHILD_BASE_W-1:0]                   child_base,
    input  logic [ RESULT_BASE_W-1:0]                   result_base,
    input  logic [       COUNT_W-1:0]                   ext_total,
    input  logic [       COUNT_W-1:0]                   ext_below,
    input  logic                                        skip_stop,
    input  logic                                        bad_row,
    input  logic                                        survivor_valid,
    input  logic [       LEVEL_W-1:0]                   survivor_level,
    input  logic [   NODE_ADDR_W-1:0]                   survivor_addr,
    input  logic [  CHILD_BASE_W-1:0]                   survivor_child_base,
    input  logic [       COUNT_W-1:0]                   survivor_total,
    input  logic [       COUNT_W-1:0]                   survivor_rank,
    input  logic                                        survivor_bare,
    input  logic                                        reached,
    input  logic                                        present,
    input  logic [       COUNT_W-1:0]                   results_total,
    input  logic [       COUNT_W-1:0]                   result_rank,
    input  logic                                        node_empties,
    input  logic [$bits(node7_t)-1:0]                   node_set,
    input  logic [$bits(node7_t)-1:0]                   node_cleared,
    input  logic [$bits(node7_t)-1:0]                   survivor_cleared,
    input  logic [         POOLS-1:0]                   empty_unlink_mask,
    input  logic [         POOLS-1:0][BLOCK_ADDR_W-1:0] empty_unlink_base,
    input  logic [         POOLS-1:0][     CLASS_W-1:0] empty_unlink_class,

    // Skip row split and merge
    output logic [               1:0]                   skip_mode,
    output logic                                        skip_read_go,
    output logic                                        skip_write_go,
    output logic                                        skip_cancel,
    input  logic                                        skip_read_done,
    input  logic                                        skip_write_done,
    input  logic                                        skip_bad_row,
    input  logic [         POOLS-1:0]                   skip_need_mask,
    input  logic [        POOL_W-1:0]                   skip_wide_pool,
    input  logic [       CLASS_W-1:0]                   skip_wide_class,
    input  logic [         POOLS-1:0]                   skip_unlink_mask,
    input  logic [         POOLS-1:0][BLOCK_ADDR_W-1:0] skip_unlink_base,
    input  logic [         POOLS-1:0][     CLASS_W-1:0] skip_unlink_class,
    input  logic [       LEVEL_W-1:0]                   skip_publish_level,
    input  logic [   NODE_ADDR_W-1:0]                   skip_publish_addr,
    input  logic [$bits(node7_t)-1:0]                   skip_publish_word
);

  fhd_cmd_if cmd ();
  fhd_rupd_block_if blocks ();
  fhd_rupd_access_if walk_access ();
  fhd_rupd_access_if skip_access ();

  access_owner_e                    access_owner;
  skip_mode_e                       mode;
  family_e                          command_family;
  logic          [BLOCK_ADDR_W-1:0] request_addr   [BANKS];
  logic          [      WORD_W-1:0] request_wdata  [BANKS];
  logic          [      WORD_W-1:0] read_data      [BANKS];

  // Connect the command link
  assign cmd.valid = cmd_valid;
  assign cmd.cmd = cmd_t'(cmd_cmd);
  assign cmd.fence_open = cmd_fence_open;
  assign cmd_ready = cmd.ready;
  assign cmd_done = cmd.done;
  assign cmd_status = cmd.status;
  assign cmd_detail = cmd.detail;
  assign cmd_publish = cmd.publish;

  // Connect the block plan
  assign plan_start = blocks.start;
  assign plan_phase = blocks.phase;
  assign plan_delete_command = blocks.delete_command;
  assign plan_need_mask = blocks.need_mask;
  assign plan_copy_pool = blocks.copy_pool;
  assign plan_copy_class = blocks.copy_class;
  assign plan_unlink_mask = blocks.unlink_mask;
  assign plan_unlink_base = blocks.unlink_base;
  assign plan_unlink_class = blocks.unlink_class;
  assign plan_publish = blocks.publish;
  assign blocks.busy = plan_busy;
  assign blocks.refused = plan_refused;
  assign blocks.taken_mask = plan_taken_mask;
  assign blocks.block_base = plan_block_base;
  assign blocks.reserve_mask = plan_reserve_mask;
  assign blocks.reserve_class = plan_reserve_class;
  assign blocks.start_room = plan_start_room;
  assign blocks.defer_room = plan_defer_room;

  // Connect the walk and skip row accesses
  assign walk_access.req = walk_req;
  assign walk_access.we = 1'b0;
  assign walk_access.bank = walk_bank;
  assign walk_access.addr = walk_addr;
  assign walk_access.wdata = '0;
  assign walk_ack = walk_access.ack;
  assign walk_rvalid = walk_access.rvalid;
  assign walk_rdata = walk_access.rdata;
  assign skip_access.req = skip_req;
  assign skip_access.we = skip_we;
  assign skip_access.bank = skip_bank;
  assign skip_access.addr = skip_addr;
  assign skip_access.wdata = skip_wdata;
  assign skip_ack = skip_access.ack;
  assign skip_rvalid = skip_access.rvalid;
  assign skip_rdata = skip_access.rdata;

  // Pack the bank requests and unpack the read data
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign own_addr[bank]  = request_addr[bank];
    assign own_wdata[bank] = request_wdata[bank];
    assign read_data[bank] = bank_rdata[bank];
  end

  assign owner = access_owner;
  assign skip_mode = mode;
  assign family = command_family;

  fhd_rupd_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd),
      .blocks(blocks),
      .walk_access(walk_access),
      .skip_access(skip_access),
      .owner(access_owner),
      .own_req(own_req),
      .own_we(own_we),
      .own_addr(request_addr),
      .own_wdata(request_wdata),
      .own_ack(own_ack),
      .own_rvalid(own_rvalid),
      .bank_rdata(read_data),
      .walk_start(walk_start),
      .family(command_family),
      .vrf(vrf),
      .key(key),
      .length(length),
      .next_hop(next_hop),
      .walk_done(walk_done),
      .prefix_level(prefix_level),
      .long_prefix(long_prefix),
      .slash48(slash48),
      .int_index(int_index),
      .root_found(root_found),
      .level(level),
      .node_addr(node_addr),
      .child_base(child_base),
      .result_base(result_base),
      .ext_total(ext_total),
      .ext_below(ext_below),
      .skip_stop(skip_stop),
      .bad_row(bad_row),
      .survivor_valid(survivor_valid),
      .survivor_level(survivor_level),
      .survivor_addr(survivor_addr),
      .survivor_child_base(survivor_child_base),
      .survivor_total(survivor_total),
      .survivor_rank(survivor_rank),
      .survivor_bare(survivor_bare),
      .reached(reached),
      .present(present),
      .results_total(results_total),
      .result_rank(result_rank),
      .node_empties(node_empties),
      .node_set(node7_t'(node_set)),
      .node_cleared(node7_t'(node_cleared)),
      .survivor_cleared(node7_t'(survivor_cleared)),
      .empty_unlink_mask(empty_unlink_mask),
      .empty_unlink_base(empty_unlink_base),
      .empty_unlink_class(empty_unlink_class),
      .skip_mode(mode),
      .skip_read_go(skip_read_go),
      .skip_write_go(skip_write_go),
      .skip_cancel(skip_cancel),
      .skip_read_done(skip_read_done),
      .skip_write_done(skip_write_done),
      .skip_bad_row(skip_bad_row),
      .skip_need_mask(skip_need_mask),
      .skip_wide_pool(skip_wide_pool),
      .skip_wide_class(skip_wide_class),
      .skip_unlink_mask(skip_unlink_mask),
      .skip_unlink_base(skip_unlink_base),
      .skip_unlink_class(skip_unlink_class),
      .skip_publish_level(skip_publish_level),
      .skip_publish_addr(skip_publish_addr),
      .skip_publish_word(node7_t'(skip_publish_word))
  );

endmodule

// Route update engine

module fhd_rupd
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          fhd_cmd_if.engine  cmd,
          fhd_bank_if.engine root_port,
          fhd_bank_if.engine node_port  [LEVELS],
          fhd_bank_if.engine result_port,
          fhd_alloc_if.rupd  alloc
);

  // Command in hand
  family_e                                             family;
  logic          [        VRF_W-1:0]                   vrf;
  logic          [   NEXT_HOP_W-1:0]                   next_hop;
  logic          [   TRIE_KEY_W-1:0]                   key;
  logic          [     LENGTH_W-1:0]                   length;

  // Walk outcome
  logic                                                walk_start;
  logic                                                walk_done;
  logic                                                walk_req;
  logic          [       BANK_W-1:0]                   walk_bank;
  logic          [ BLOCK_ADDR_W-1:0]                   walk_addr;
  logic          [      LEVEL_W-1:0]                   prefix_level;
  logic                                                long_prefix;
  logic                                                slash48;
  logic          [  INT_INDEX_W-1:0]                   int_index;
  logic                                                root_found;
  logic          [      LEVEL_W-1:0]                   level;
  logic          [  NODE_ADDR_W-1:0]                   node_addr;
  logic          [ CHILD_BASE_W-1:0]                   child_base;
  logic          [RESULT_BASE_W-1:0]                   result_base;
  logic          [      COUNT_W-1:0]                   ext_total;
  logic          [      COUNT_W-1:0]                   ext_below;
  logic                                                skip_stop;
  logic                                                bad_row;
  logic          [      LEVEL_W-1:0]                   split_level;
  skip_t                                               skip_fields;
  logic                                                above_valid;
  logic          [      LEVEL_W-1:0]                   above_level;
  logic          [  NODE_ADDR_W-1:0]                   above_addr;
  skip_t                                               above_fields;
  logic                                                survivor_valid;
  logic          [      LEVEL_W-1:0]                   survivor_level;
  logic          [  NODE_ADDR_W-1:0]                   survivor_addr;
  logic          [ CHILD_BASE_W-1:0]                   survivor_child_base;
  logic          [      COUNT_W-1:0]                   survivor_total;
  logic          [      COUNT_W-1:0]                   survivor_rank;
  logic                                                survivor_bare;
  logic                                                survivor_above_valid;
  logic          [      LEVEL_W-1:0]                   survivor_above_level;
  logic          [  NODE_ADDR_W-1:0]                   survivor_above_addr;
  skip_t                                               survivor_above_fields;
  logic                                                reached;
  logic                                                present;
  logic          [      COUNT_W-1:0]                   results_total;
  logic          [      COUNT_W-1:0]                   result_rank;
  logic                                                node_empties;
  node7_t                                              node_set;
  node7_t                                              node_cleared;
  node7_t                                              survivor_cleared;
  logic          [        POOLS-1:0]                   empty_unlink_mask;
  logic          [        POOLS-1:0][BLOCK_ADDR_W-1:0] empty_unlink_base;
  logic          [        POOLS-1:0][     CLASS_W-1:0] empty_unlink_class;

  // Skip row split and merge
  skip_mode_e                                          skip_mode;
  logic                                                skip_read_go;
  logic                                                skip_write_go;
  logic                                                skip_cancel;
  logic                                                skip_read_done;
  logic                                                skip_write_done;
  logic          [        POOLS-1:0]                   skip_need_mask;
  logic          [       POOL_W-1:0]                   skip_wide_pool;
  logic          [      CLASS_W-1:0]                   skip_wide_class;
  logic          [        POOLS-1:0]                   skip_unlink_mask;
  logic          [        POOLS-1:0][BLOCK_ADDR_W-1:0] skip_unlink_base;
  logic          [        POOLS-1:0][     CLASS_W-1:0] skip_unlink_class;
  logic          [      LEVEL_W-1:0]                   skip_publish_level;
  logic          [  NODE_ADDR_W-1:0]                   skip_publish_addr;
  node7_t                                              skip_publish_word;
  logic                                                skip_bad_row;

  // Bank accesses
  access_owner_e                                       owner;
  logic          [        BANKS-1:0]                   own_req;
  logic          [        BANKS-1:0]                   own_we;
  logic          [ BLOCK_ADDR_W-1:0]                   own_addr              [BANKS];
  logic          [       WORD_W-1:0]                   own_wdata             [BANKS];
  logic          [        BANKS-1:0]                   own_ack;
  logic          [        BANKS-1:0]                   own_rvalid;
  logic          [       WORD_W-1:0]                   bank_rdata            [BANKS];

  fhd_rupd_block_if blocks ();
  fhd_rupd_access_if walk_access ();
  fhd_rupd_access_if skip_access ();

  fhd_rupd_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd),
      .blocks(blocks),
      .walk_access(walk_access),
      .skip_access(skip_access),
      .owner(owner),
      .own_req(own_req),
      .own_we(own_we),
      .own_addr(own_addr),
      .own_wdata(own_wdata),
      .own_ack(own_ack),
      .own_rvalid(own_rvalid),
      .bank_rdata(bank_rdata),
      .walk_start(walk_start),
      .family(family),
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
      .node_set(node_set),
      .node_cleared(node_cleared),
      .survivor_cleared(survivor_cleared),
      .empty_unlink_mask(empty_unlink_mask),
      .empty_unlink_base(empty_unlink_base),
      .empty_unlink_class(empty_unlink_class),
      .skip_mode(skip_mode),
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
      .skip_publish_word(skip_publish_word)
  );

  fhd_rupd_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .start(walk_start),
      .family(family),
      .vrf(vrf),
      .key(key),
      .length(length),
      .done(walk_done),
      .acc_req(walk_req),
      .acc_bank(walk_bank),
      .acc_addr(walk_addr),
      .acc_ack(walk_access.ack),
      .acc_rvalid(walk_access.rvalid),
      .acc_rdata(walk_access.rdata),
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
      .split_level(split_level),
      .skip_fields(skip_fields),
      .above_valid(above_valid),
      .above_level(above_level),
      .above_addr(above_addr),
      .above_fields(above_fields),
      .survivor_valid(survivor_valid),
      .survivor_level(survivor_level),
      .survivor_addr(survivor_addr),
      .survivor_child_base(survivor_child_base),
      .survivor_total(survivor_total),
      .survivor_rank(survivor_rank),
      .survivor_bare(survivor_bare),
      .survivor_above_valid(survivor_above_valid),
      .survivor_above_level(survivor_above_level),
      .survivor_above_addr(survivor_above_addr),
      .survivor_above_fields(survivor_above_fields),
      .reached(reached),
      .present(present),
      .results_total(results_total),
      .result_rank(result_rank),
      .node_empties(node_empties),
      .node_set(node_set),
      .node_cleared(node_cleared),
      .survivor_cleared(survivor_cleared),
      .empty_unlink_mask(empty_unlink_mask),
      .empty_unlink_base(empty_unlink_base),
      .empty_unlink_class(empty_unlink_class)
  );

  // The walk only reads
  assign walk_access.req   = walk_req;
  assign walk_access.we    = 1'b0;
  assign walk_access.bank  = walk_bank;
  assign walk_access.addr  = walk_addr;
  assign walk_access.wdata = '0;

  fhd_rupd_skip u_skip (
      .clk(clk),
      .rst_n(rst_n),
      .mode(skip_mode),
      .read_go(skip_read_go),
      .write_go(skip_write_go),
      .cancel(skip_cancel),
      .read_done(skip_read_done),
      .write_done(skip_write_done),
      .key(key),
      .next_hop(next_hop),
      .prefix_level(prefix_level),
      .long_prefix(long_prefix),
      .slash48(slash48),
      .int_index(int_index),
      .level(level),
      .node_addr(node_addr),
      .skip_fields(skip_fields),
      .split_level(split_level),
      .node_cleared(node_cleared),
      .above_valid(above_valid),
      .above_level(above_level),
      .above_addr(above_addr),
      .above_fields(above_fields),
      .survivor_level(survivor_level),
      .survivor_addr(survivor_addr),
      .survivor_rank(survivor_rank),
      .survivor_cleared(survivor_cleared),
      .survivor_above_valid(survivor_above_valid),
      .survivor_above_level(survivor_above_level),
      .survivor_above_addr(survivor_above_addr),
      .survivor_above_fields(survivor_above_fields),
      .empty_unlink_mask(empty_unlink_mask),
      .empty_unlink_base(empty_unlink_base),
      .empty_unlink_class(empty_unlink_class),
      .block_base(blocks.block_base),
      .need_mask(skip_need_mask),
      .wide_pool(skip_wide_pool),
      .wide_class(skip_wide_class),
      .unlink_mask(skip_unlink_mask),
      .unlink_base(skip_unlink_base),
      .unlink_class(skip_unlink_class),
      .publish_level(skip_publish_level),
      .publish_addr(skip_publish_addr),
      .publish_word(skip_publish_word),
      .bad_row(skip_bad_row),
      .access(skip_access)
  );

  // Pass the block requests alone to the keeper, because u_ports drives the memory link
  fhd_alloc_if block_alloc ();

  assign alloc.req = block_alloc.req;
  assign alloc.op = block_alloc.op;
  assign alloc.pool = block_alloc.pool;
  assign alloc.size_class = block_alloc.size_class;
  assign alloc.base = block_alloc.base;
  assign alloc.use_reserve = block_alloc.use_reserve;
  assign alloc.refill = block_alloc.refill;
  assign alloc.refill_class = block_alloc.refill_class;
  assign alloc.publish = block_alloc.publish;
  assign alloc.hold = block_alloc.hold;
  assign block_alloc.ack = alloc.ack;
  assign block_alloc.granted = alloc.granted;
  assign block_alloc.from_reserve = alloc.from_reserve;
  assign block_alloc.grant_base = alloc.grant_base;
  assign block_alloc.defer_room = alloc.defer_room;
  assign block_alloc.start_room = alloc.start_room;

  fhd_rupd_blocks u_blocks (
      .clk  (clk),
      .rst_n(rst_n),
      .plan (blocks),
      .alloc(block_alloc)
  );

  fhd_rupd_ports u_ports (
      .clk(clk),
      .rst_n(rst_n),
      .own_req(own_req),
      .own_we(own_we),
      .own_addr(own_addr),
      .own_wdata(own_wdata),
      .own_ack(own_ack),
      .own_rvalid(own_rvalid),
      .bank_rdata(bank_rdata),
      .link_req(alloc.mem_req),
      .link_we(alloc.mem_we),
      .link_addr(alloc.mem_addr),
      .link_wdata(alloc.mem_wdata),
      .link_ack(alloc.mem_ack),
      .link_rvalid(alloc.mem_rvalid),
      .link_rdata(alloc.mem_rdata),
      .root_port(root_port),
      .node_port(node_port),
      .result_port(result_port)
  );

endmodule

// Route update trie walk with flat ports

module fhd_rupd_walk_layout
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Command in hand
    input  logic                  start,
    input  logic                  family,
    input  logic [     VRF_W-1:0] vrf,
    input  logic [TRIE_KEY_W-1:0] key,
    input  logic [  LENGTH_W-1:0] length,
    output logic                  done,

    // Bank access
    output logic                    acc_req,
    output logic [      BANK_W-1:0] acc_bank,
    output logic [BLOCK_ADDR_W-1:0] acc_addr,
    input  logic                    acc_ack,
    input  logic                    acc_rvalid,
    input  logic [      WORD_W-1:0] acc_rdata,

    // Prefix and the node where the walk stopped
    output logic [       LEVEL_W-1:0] prefix_level,
    output logic                      long_prefix,
    output logic                      slash48,
    output logic [   INT_INDEX_W-1:0] int_index,
    output logic                      root_found,
    output logic [       LEVEL_W-1:0] level,
    output logic [   NODE_ADDR_W-1:0] node_addr,
    output logic [  CHILD_BASE_W-1:0] child_base,
    output logic [ RESULT_BASE_W-1:0] result_base,
    output logic [       COUNT_W-1:0] ext_total,
    output logic [       COUNT_W-1:0] ext_below,
    output logic                      reached,
    output logic                      present,
    output logic [       COUNT_W-1:0] results_total,
    output logic [       COUNT_W-1:0] result_rank,
    output logic                      node_empties,
    output logic [$bits(node7_t)-1:0] node_set,
    output logic [$bits(node7_t)-1:0] node_cleared,

    // Skip rows met on the way
    output logic                     skip_stop,
    output logic                     bad_row,
    output logic [      LEVEL_W-1:0] split_level,
    output logic [$bits(skip_t)-1:0] skip_fields,
    output logic                     above_valid,
    output logic [      LEVEL_W-1:0] above_level,
    output logic [  NODE_ADDR_W-1:0] above_addr,
    output logic [$bits(skip_t)-1:0] above_fields,

    // Deepest node that survives a delete
    output logic                      survivor_valid,
    output logic [       LEVEL_W-1:0] survivor_level,
    output logic [   NODE_ADDR_W-1:0] survivor_addr,
    output logic [  CHILD_BASE_W-1:0] survivor_child_base,
    output logic [       COUNT_W-1:0] survivor_total,
    output logic [       COUNT_W-1:0] survivor_rank,
    output logic                      survivor_bare,
    output logic                      survivor_above_valid,
    output logic [       LEVEL_W-1:0] survivor_above_level,
    output logic [   NODE_ADDR_W-1:0] survivor_above_addr,
    output logic [ $bits(skip_t)-1:0] survivor_above_fields,
    output logic [$bits(node7_t)-1:0] survivor_cleared,

    // Blocks unlinked when the node empties
    output logic [POOLS-1:0]                   empty_unlink_mask,
    output logic [POOLS-1:0][BLOCK_ADDR_W-1:0] empty_unlink_base,
    output logic [POOLS-1:0][     CLASS_W-1:0] empty_unlink_class
);

  skip_t  skip_row_fields;
  skip_t  above_row_fields;
  skip_t  survivor_above_row_fields;
  node7_t set_row;
  node7_t cleared_row;
  node7_t survivor_cleared_row;

  fhd_rupd_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .family(family_e'(family)),
      .vrf(vrf),
      .key(key),
      .length(length),
      .done(done),
      .acc_req(acc_req),
      .acc_bank(acc_bank),
      .acc_addr(acc_addr),
      .acc_ack(acc_ack),
      .acc_rvalid(acc_rvalid),
      .acc_rdata(acc_rdata),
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
      .skip_fields(skip_row_fields),
      .above_valid(above_valid),
      .above_level(above_level),
      .above_addr(above_addr),
      .above_fields(above_row_fields),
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
      .survivor_above_fields(survivor_above_row_fields),
      .reached(reached),
      .present(present),
      .results_total(results_total),
      .result_rank(result_rank),
      .node_empties(node_empties),
      .node_set(set_row),
      .node_cleared(cleared_row),
      .survivor_cleared(survivor_cleared_row),
      .empty_unlink_mask(empty_unlink_mask),
      .empty_unlink_base(empty_unlink_base),
      .empty_unlink_class(empty_unlink_class)
  );

  assign skip_fields = skip_row_fields;
  assign above_fields = above_row_fields;
  assign survivor_above_fields = survivor_above_row_fields;
  assign node_set = set_row;
  assign node_cleared = cleared_row;
  assign survivor_cleared = survivor_cleared_row;

endmodule

// Row store of the ACL update unit with flat ports

module fhd_aupd_rows_layout
  import fhd_pkg::*;
  import fhd_aupd_pkg::*;
(
    input logic clk,

    // Command, step and configuration
    input logic [$bits(aupd_state_e)-1:0]                         state,
    input logic [       $bits(cmd_t)-1:0]                         cmd_in,
    input logic [         ACL_TUPLES-1:0][$bits(tuple_cfg_t)-1:0] tuples,
    input logic                                                   rule_family_bad,
    input logic                                                   mask_bad,
    input logic                                                   mask_busy,

    // Hash and stash search results
    input logic [         ACL_WAYS-1:0][  ACL_INDEX_W-1:0] acl_hash_bucket,
    input logic [        HOST_WAYS-1:0][ HOST_INDEX_W-1:0] host_hash_bucket,
    input logic                                            scan_hit,
    input logic [    STASH_INDEX_W-1:0]                    scan_hit_index,
    input logic                                            scan_free_found,
    input logic [    STASH_INDEX_W-1:0]                    scan_free_index,
    input logic [         ACL_WAYS-1:0]                    refill_found,
    input logic [         ACL_WAYS-1:0][STASH_INDEX_W-1:0] refill_index,
    input logic [$bits(acl_rule_t)-1:0]                    stash_rule,

    // Rows read from the tables
    input logic [ACL_BANKS-1:0]                 acl_rvalid,
    input logic [ACL_BANKS-1:0][ ACL_ROW_W-1:0] acl_rdata,
    input logic [HOST_WAYS-1:0]                 host_rvalid,
    input logic [HOST_WAYS-1:0][HOST_ROW_W-1:0] host_rdata,

    // Path search and sequencer
    input logic               search_finished,
    input logic               search_found,
    input logic [MOVES_W-1:0] search_moves,
    input logic               path_way,
    input logic               path_slot,
    input logic               path_root,
    input logic               path_leaf,
    input logic               source_slot,

    // Captured command and outcome
    output logic [             VRF_W-1:0] cmd_vrf,
    output logic [   $bits(family_e)-1:0] cmd_family,
    output logic [            ADDR_W-1:0] cmd_addr,
    output logic [           TUPLE_W-1:0] cmd_tuple,
    output logic                          cmd_enable,
    output logic [  $bits(acl_key_t)-1:0] cmd_mask,
    output logic [     RANGE_INDEX_W-1:0] cmd_range_index,
    output logic [$bits(range_cfg_t)-1:0] cmd_range,
    output logic [  $bits(aupd_op_t)-1:0] op,
    output logic                          wide,
    output logic [ $bits(acl_rule_t)-1:0] rule,
    output logic [         ACL_BANKS-1:0] acl_target,
    output logic [   $bits(status_e)-1:0] status,
    output logic [          DETAIL_W-1:0] detail,

    // Buckets, stash places and rows
    output logic [     ACL_WAYS-1:0][ ACL_INDEX_W-1:0]                acl_bucket,
    output logic [    HOST_WAYS-1:0][HOST_INDEX_W-1:0]                host_bucket,
    output logic                                                      stash_free_found,
    output logic [STASH_INDEX_W-1:0]                                  stash_index,
    output logic [STASH_INDEX_W-1:0]                                  refill_select,
    output logic                                                      stash_clear,
    output logic [     ACL_WAYS-1:0][             1:0][ACL_ROW_W-1:0] acl_rows,
    output logic [    HOST_WAYS-1:0][  HOST_ROW_W-1:0]                host_rows,
    output logic [     ACL_WAYS-1:0][   ACL_SLOTS-1:0]                acl_occupied,
    output logic [    HOST_WAYS-1:0][  HOST_SLOTS-1:0]                host_occupied,
    output logic [              1:0][   ACL_ROW_W-1:0]                acl_write_rows,
    output logic [   HOST_ROW_W-1:0]                                  host_write_row,

    // Placement decisions
    output logic found,
    output logic slot_free,
    output logic in_table,
    output logic place_way,
    output logic refill_here
);

  // Bring out only the command fields that the other parts read. The rest have no reader outside
  // the row store, so synthesis of the whole unit drops them as outputs.
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_t cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmd_vrf = cmd.vrf;
  assign cmd_family = cmd.family;
  assign cmd_addr = cmd.addr;
  assign cmd_tuple = cmd.tuple;
  assign cmd_enable = cmd.enable;
  assign cmd_mask = cmd.mask;
  assign cmd_range_index = cmd.range_index;
  assign cmd_range = cmd.range;

  fhd_aupd_rows u_rows (
      .clk(clk),
      .state(aupd_state_e'(state)),
      .cmd_in(cmd_in),
      .tuples(tuples),
      .rule_family_bad(rule_family_bad),
      .mask_bad(mask_bad),
      .mask_busy(mask_busy),
      .acl_hash_bucket(acl_hash_bucket),
      .host_hash_bucket(host_hash_bucket),
      .scan_hit(scan_hit),
      .scan_hit_index(scan_hit_index),
      .scan_free_found(scan_free_found),
      .scan_free_index(scan_free_index),
      .refill_found(refill_found),
      .refill_index(refill_index),
      .stash_rule(stash_rule),
      .acl_rvalid(acl_rvalid),
      .acl_rdata(acl_rdata),
      .host_rvalid(host_rvalid),
      .host_rdata(host_rdata),
      .search_finished(search_finished),
      .search_found(search_found),
      .search_moves(search_moves),
      .path_way(path_way),
      .path_slot(path_slot),
      .path_root(path_root),
      .path_leaf(path_leaf),
      .source_slot(source_slot),
      .cmd(cmd),
      .op(op),
      .wide(wide),
      .rule(rule),
      .acl_target(acl_target),
      .status(status),
      .detail(detail),
      .acl_bucket(acl_bucket),
      .host_bucket(host_bucket),
      .stash_free_found(stash_free_found),
      .stash_index(stash_index),
      .refill_select(refill_select),
      .stash_clear(stash_clear),
      .acl_rows(acl_rows),
      .host_rows(host_rows),
      .acl_occupied(acl_occupied),
      .host_occupied(host_occupied),
      .acl_write_rows(acl_write_rows),
      .host_write_row(host_write_row),
      .found(found),
      .slot_free(slot_free),
      .in_table(in_table),
      .place_way(place_way),
      .refill_here(refill_here)
  );

endmodule

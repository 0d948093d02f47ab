// Stash search of the ACL update unit with flat ports

module fhd_aupd_stash_scan_layout
  import fhd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Command identity and buckets
    input logic                                           start,
    input logic [           TUPLE_W-1:0]                  tuple,
    input logic [  $bits(acl_key_t)-1:0]                  key,
    input logic [$bits(range_ref_t)-1:0]                  range0,
    input logic [$bits(range_ref_t)-1:0]                  range1,
    input logic [          ACL_WAYS-1:0][ACL_INDEX_W-1:0] bucket,

    // Compared fields of every stash entry
    input logic [STASH_ENTRIES-1:0]                                          entry_valid,
    input logic [STASH_ENTRIES-1:0][           TUPLE_W-1:0]                  entry_tuple,
    input logic [STASH_ENTRIES-1:0][          ACL_WAYS-1:0][ACL_INDEX_W-1:0] entry_bucket,
    input logic [STASH_ENTRIES-1:0][$bits(range_ref_t)-1:0]                  entry_range0,
    input logic [STASH_ENTRIES-1:0][$bits(range_ref_t)-1:0]                  entry_range1,

    // Stash read port
    output logic                         read_req,
    output logic [    STASH_INDEX_W-1:0] read_index,
    input  logic                         read_valid,
    input  logic [$bits(acl_rule_t)-1:0] read_rule,

    // Search results
    input  logic [    STASH_INDEX_W-1:0]                    refill_select,
    output logic                                            out_valid,
    output logic                                            hit,
    output logic [    STASH_INDEX_W-1:0]                    hit_index,
    output logic                                            free_found,
    output logic [    STASH_INDEX_W-1:0]                    free_index,
    output logic [         ACL_WAYS-1:0]                    refill_found,
    output logic [         ACL_WAYS-1:0][STASH_INDEX_W-1:0] refill_index,
    output logic [    STASH_COUNT_W-1:0]                    used_count,
    output logic [$bits(acl_rule_t)-1:0]                    entry_rule
);

  fhd_aupd_stash_scan u_stash_scan (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .tuple(tuple),
      .key(key),
      .range0(range0),
      .range1(range1),
      .bucket(bucket),
      .entry_valid(entry_valid),
      .entry_tuple(entry_tuple),
      .entry_bucket(entry_bucket),
      .entry_range0(entry_range0),
      .entry_range1(entry_range1),
      .read_req(read_req),
      .read_index(read_index),
      .read_valid(read_valid),
      .read_rule(read_rule),
      .refill_select(refill_select),
      .out_valid(out_valid),
      .hit(hit),
      .hit_index(hit_index),
      .free_found(free_found),
      .free_index(free_index),
      .refill_found(refill_found),
      .refill_index(refill_index),
      .used_count(used_count),
      .entry_rule(entry_rule)
  );

endmodule

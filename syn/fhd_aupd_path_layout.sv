// Cuckoo path search of the ACL update unit with flat ports

module fhd_aupd_path_layout
  import fhd_pkg::*;
  import fhd_aupd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Command
    input logic                 start,
    input logic                 host,
    input logic [  TUPLE_W-1:0] tuple,
    input logic [ACL_BANKS-1:0] acl_target,

    // Table port traffic
    input logic [ACL_BANKS-1:0]                  acl_ack,
    input logic [ACL_BANKS-1:0]                  acl_we,
    input logic [ACL_BANKS-1:0][ACL_INDEX_W-1:0] acl_addr,
    input logic [ACL_BANKS-1:0][  ACL_ROW_W-1:0] acl_wdata,
    input logic [ACL_BANKS-1:0]                  acl_rvalid,
    input logic [HOST_WAYS-1:0]                  host_ack,
    input logic [HOST_WAYS-1:0]                  host_rvalid,

    // Rows and buckets
    input logic [ ACL_WAYS-1:0][   ACL_SLOTS-1:0] acl_occupied,
    input logic [HOST_WAYS-1:0][  HOST_SLOTS-1:0] host_occupied,
    input logic                                   acl_hash_valid,
    input logic [ ACL_WAYS-1:0][ ACL_INDEX_W-1:0] acl_hash_bucket,
    input logic                                   host_hash_valid,
    input logic [HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_hash_bucket,
    input logic [ ACL_WAYS-1:0][ ACL_INDEX_W-1:0] acl_bucket,
    input logic [HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_bucket,
    input logic                                   path_next,

    // Search reads and jobs
    output logic [SEARCH_WAYS-1:0]               read_req,
    output logic [SEARCH_WAYS-1:0][BUCKET_W-1:0] read_index,
    output logic                                 job_valid,
    output logic                                 job_way,
    output logic                                 job_slot,

    // Outcome and path
    output logic                                 finished,
    output logic                                 found,
    output logic [    MOVES_W-1:0]               moves,
    output logic                                 path_way,
    output logic                                 path_slot,
    output logic                                 path_root,
    output logic                                 path_leaf,
    output logic                                 source_slot,
    output logic [SEARCH_WAYS-1:0][BUCKET_W-1:0] move_index
);

  // Leave the read count and the free flags inside. Only the bound checker reads them, so
  // synthesis of the whole unit drops them as outputs.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [READS_W-1:0] reads;
  logic [ACL_BANKS-1:0][ACL_ROWS-1:0] acl_free;
  /* verilator lint_on UNUSEDSIGNAL */

  fhd_aupd_path u_path (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .host(host),
      .tuple(tuple),
      .acl_target(acl_target),
      .acl_ack(acl_ack),
      .acl_we(acl_we),
      .acl_addr(acl_addr),
      .acl_wdata(acl_wdata),
      .acl_rvalid(acl_rvalid),
      .host_ack(host_ack),
      .host_rvalid(host_rvalid),
      .acl_occupied(acl_occupied),
      .host_occupied(host_occupied),
      .acl_hash_valid(acl_hash_valid),
      .acl_hash_bucket(acl_hash_bucket),
      .host_hash_valid(host_hash_valid),
      .host_hash_bucket(host_hash_bucket),
      .acl_bucket(acl_bucket),
      .host_bucket(host_bucket),
      .path_next(path_next),
      .read_req(read_req),
      .read_index(read_index),
      .job_valid(job_valid),
      .job_way(job_way),
      .job_slot(job_slot),
      .finished(finished),
      .found(found),
      .moves(moves),
      .reads(reads),
      .path_way(path_way),
      .path_slot(path_slot),
      .path_root(path_root),
      .path_leaf(path_leaf),
      .source_slot(source_slot),
      .move_index(move_index),
      .acl_free(acl_free)
  );

endmodule

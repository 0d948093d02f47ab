// Cuckoo path search with bucket free map

module fhd_aupd_path
  import fhd_pkg::*;
  import fhd_aupd_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         start,
    input  logic                                         host,
    input  logic     [    TUPLE_W-1:0]                   tuple,
    input  logic     [  ACL_BANKS-1:0]                   acl_target,
    input  logic     [  ACL_BANKS-1:0]                   acl_ack,
    input  logic     [  ACL_BANKS-1:0]                   acl_we,
    input  logic     [  ACL_BANKS-1:0][ ACL_INDEX_W-1:0] acl_addr,
    input  acl_row_t [  ACL_BANKS-1:0]                   acl_wdata,
    input  logic     [  ACL_BANKS-1:0]                   acl_rvalid,
    input  logic     [  HOST_WAYS-1:0]                   host_ack,
    input  logic     [  HOST_WAYS-1:0]                   host_rvalid,
    input  logic     [   ACL_WAYS-1:0][   ACL_SLOTS-1:0] acl_occupied,
    input  logic     [  HOST_WAYS-1:0][  HOST_SLOTS-1:0] host_occupied,
    input  logic                                         acl_hash_valid,
    input  logic     [   ACL_WAYS-1:0][ ACL_INDEX_W-1:0] acl_hash_bucket,
    input  logic                                         host_hash_valid,
    input  logic     [  HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_hash_bucket,
    input  logic     [   ACL_WAYS-1:0][ ACL_INDEX_W-1:0] acl_bucket,
    input  logic     [  HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_bucket,
    input  logic                                         path_next,
    output logic     [SEARCH_WAYS-1:0]                   read_req,
    output logic     [SEARCH_WAYS-1:0][    BUCKET_W-1:0] read_index,
    output logic                                         job_valid,
    output logic                                         job_way,
    output logic                                         job_slot,
    output logic                                         finished,
    output logic                                         found,
    output logic     [    MOVES_W-1:0]                   moves,
    output logic     [    READS_W-1:0]                   reads,
    output logic                                         path_way,
    output logic                                         path_slot,
    output logic                                         path_root,
    output logic                                         path_leaf,
    output logic                                         source_slot,
    output logic     [SEARCH_WAYS-1:0][    BUCKET_W-1:0] move_index,
    output logic     [  ACL_BANKS-1:0][    ACL_ROWS-1:0] acl_free
);

  // Keep a free bit per ACL bucket. An IPv6 tuple reads the bits of its even tuple's banks.
  logic [ACL_WAYS-1:0] acl_child_free;

  fhd_aupd_free_map u_free_map (
      .clk(clk),
      .rst_n(rst_n),
      .write(acl_ack & acl_we),
      .write_index(acl_addr),
      .write_row(acl_wdata),
      .free(acl_free)
  );

  for (genvar w = 0; w < ACL_WAYS; w++) begin : g_child_free
    assign acl_child_free[w] = acl_free[{tuple, 1'(w)}][acl_hash_bucket[w][ACL_ROW_SELECT_W-1:0]];
  end

  // Steer the search to the table of the command
  logic [SEARCH_WAYS-1:0]                   read_ack;
  logic [SEARCH_WAYS-1:0]                   read_rvalid;
  logic [SEARCH_WAYS-1:0][SEARCH_SLOTS-1:0] row_used;
  logic [SEARCH_WAYS-1:0][    BUCKET_W-1:0] child_bucket;
  logic [SEARCH_WAYS-1:0]                   child_free;
  logic                                     child_valid;
  logic [SEARCH_WAYS-1:0][    BUCKET_W-1:0] root;
  logic [   BUCKET_W-1:0]                   path_index;
  logic [   BUCKET_W-1:0]                   source_index;
  logic [SEARCH_WAYS-1:0][    BUCKET_W-1:0] move_index_q;

  for (genvar w = 0; w < SEARCH_WAYS; w++) begin : g_way
    assign read_ack[w] = host ? host_ack[w] : |(acl_ack & acl_target & WAY_BANKS[w]);
    assign read_rvalid[w] = host ? host_rvalid[w] : |(acl_rvalid & acl_target & WAY_BANKS[w]);
    assign row_used[w] = host ? host_occupied[w] : acl_occupied[w];
    assign child_bucket[w] = host ? BUCKET_W'(host_hash_bucket[w]) : BUCKET_W'(acl_hash_bucket[w]);
    assign child_free[w] = !host && acl_child_free[w];
    assign root[w] = host ? BUCKET_W'(host_bucket[w]) : BUCKET_W'(acl_bucket[w]);
    assign move_index[w] = move_index_q[w];
  end

  // Register the move buckets, which cross the sequencer part to the table ports. The walk
  // position changes only in the step before a move's reads are requested.
  always_ff @(posedge clk) begin
    for (int unsigned w = 0; w < SEARCH_WAYS; w++) begin
      move_index_q[w] <= (path_way == 1'(w)) ? path_index : source_index;
    end
  end

  assign child_valid = host ? host_hash_valid : acl_hash_valid;

  fhd_aupd_search u_search (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .root(root),
      .read_req(read_req),
      .read_index(read_index),
      .read_ack(read_ack),
      .read_rvalid(read_rvalid),
      .row_used(row_used),
      .job_valid(job_valid),
      .job_way(job_way),
      .job_slot(job_slot),
      .child_valid(child_valid),
      .child_bucket(child_bucket),
      .child_free(child_free),
      .finished(finished),
      .found(found),
      .moves(moves),
      .reads(reads),
      .path_next(path_next),
      .path_way(path_way),
      .path_index(path_index),
      .path_slot(path_slot),
      .path_root(path_root),
      .path_leaf(path_leaf),
      .source_index(source_index),
      .source_slot(source_slot)
  );

endmodule

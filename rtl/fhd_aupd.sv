// ACL and host table update engine

module fhd_aupd
  import fhd_pkg::*;
  import fhd_aupd_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          fhd_cmd_if.engine   cmd,
          fhd_cfg_if.writer   cfg,
          fhd_bank_if.engine  acl_port [ACL_BANKS],
          fhd_bank_if.engine  host_port[HOST_WAYS],
          fhd_stash_if.engine stash,
          fhd_stat_if.aupd    stat
);

  // Command port
  logic                                           cmd_valid;
  logic                                           cmd_ready;
  cmd_t                                           cmd_in;
  logic                                           cmd_done;
  status_e                                        cmd_status;
  logic         [ DETAIL_W-1:0]                   cmd_detail;
  logic                                           fence_open;
  logic                                           cmd_publish;

  // Table ports
  logic         [ACL_BANKS-1:0]                   acl_req;
  logic         [ACL_BANKS-1:0]                   acl_we;
  logic         [ACL_BANKS-1:0][ ACL_INDEX_W-1:0] acl_addr;
  acl_row_t     [ACL_BANKS-1:0]                   acl_wdata;
  logic         [ACL_BANKS-1:0]                   acl_ack;
  logic         [ACL_BANKS-1:0]                   acl_rvalid;
  acl_row_t     [ACL_BANKS-1:0]                   acl_rdata;
  logic         [HOST_WAYS-1:0]                   host_req;
  logic         [HOST_WAYS-1:0]                   host_we;
  logic         [HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_addr;
  host_row_t    [HOST_WAYS-1:0]                   host_wdata;
  logic         [HOST_WAYS-1:0]                   host_ack;
  logic         [HOST_WAYS-1:0]                   host_rvalid;
  host_row_t    [HOST_WAYS-1:0]                   host_rdata;
  logic                                           stash_wr_req;
  logic                                           stash_wr_ack;
  stash_entry_t                                   stash_wr_entry;
  logic                                           tuple_we;
  logic                                           range_we;

  // Connect the command interface
  assign cmd_valid = cmd.valid;
  assign cmd_in = cmd.cmd;
  assign fence_open = cmd.fence_open;
  assign cmd.ready = cmd_ready;
  assign cmd.done = cmd_done;
  assign cmd.status = cmd_status;
  assign cmd.detail = cmd_detail;
  assign cmd.publish = cmd_publish;

  // Connect the table ports
  for (genvar b = 0; b < ACL_BANKS; b++) begin : g_acl_port
    assign acl_port[b].req = acl_req[b];
    assign acl_port[b].we = acl_we[b];
    assign acl_port[b].addr = acl_addr[b];
    assign acl_port[b].wdata = ACL_ROW_W'(acl_wdata[b]);
    assign acl_ack[b] = acl_port[b].ack;
    assign acl_rvalid[b] = acl_port[b].rvalid;
    assign acl_rdata[b] = acl_row_t'(acl_port[b].rdata);
  end

  for (genvar w = 0; w < HOST_WAYS; w++) begin : g_host_port
    assign host_port[w].req = host_req[w];
    assign host_port[w].we = host_we[w];
    assign host_port[w].addr = host_addr[w];
    assign host_port[w].wdata = HOST_ROW_W'(host_wdata[w]);
    assign host_ack[w] = host_port[w].ack;
    assign host_rvalid[w] = host_port[w].rvalid;
    assign host_rdata[w] = host_row_t'(host_port[w].rdata);
  end

  // Sequencer outputs
  aupd_state_e                                       state;
  logic                                              acl_hash_start;
  logic                                              host_hash_start;
  logic        [    ACL_BANKS-1:0]                   acl_read_pending;
  logic        [    ACL_BANKS-1:0]                   acl_write_pending;
  logic        [    HOST_WAYS-1:0]                   host_read_pending;
  logic        [    HOST_WAYS-1:0]                   host_write_pending;
  logic                                              publishing;
  logic                                              refill;
  logic                                              write_open;
  logic        [    ACL_BANKS-1:0]                   acl_search;
  logic        [    HOST_WAYS-1:0]                   host_search;
  logic                                              search_start;
  logic                                              path_next;
  logic                                              rule_family_bad;
  logic                                              mask_bad;
  logic                                              mask_busy;
  logic                                              searching;
  logic                                              moving;

  // Captured command and rows. The tag and the prefix length go unused, hence the waiver.
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_t                                              cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  aupd_op_t                                          op;
  logic                                              wide;
  acl_rule_t                                         rule;
  logic        [    ACL_BANKS-1:0]                   acl_target;
  logic        [     ACL_WAYS-1:0][ ACL_INDEX_W-1:0] acl_bucket;
  logic        [    HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_bucket;
  logic                                              stash_free_found;
  logic        [STASH_INDEX_W-1:0]                   stash_index;
  logic                                              stash_clear;
  acl_row_t    [     ACL_WAYS-1:0][             1:0] acl_rows;
  host_row_t   [    HOST_WAYS-1:0]                   host_rows;
  logic        [     ACL_WAYS-1:0][   ACL_SLOTS-1:0] acl_occupied;
  logic        [    HOST_WAYS-1:0][  HOST_SLOTS-1:0] host_occupied;
  acl_row_t    [              1:0]                   acl_write_rows;
  host_row_t                                         host_write_row;
  logic                                              found;
  logic                                              slot_free;
  logic                                              in_table;
  logic                                              place_way;
  logic                                              refill_here;

  // Path search and walk
  logic        [  SEARCH_WAYS-1:0]                   search_read_req;
  logic        [  SEARCH_WAYS-1:0][    BUCKET_W-1:0] search_read_index;
  logic                                              job_valid;
  logic                                              job_way;
  logic                                              job_slot;
  logic                                              search_finished;
  logic                                              search_found;
  logic        [      MOVES_W-1:0]                   search_moves;
  logic        [      READS_W-1:0]                   search_reads;
  logic                                              path_way;
  logic                                              path_slot;
  logic                                              path_root;
  logic                                              path_leaf;
  logic                                              source_slot;
  logic        [  SEARCH_WAYS-1:0][    BUCKET_W-1:0] move_index;
  logic        [    ACL_BANKS-1:0][    ACL_ROWS-1:0] acl_free;

  assign searching = (state == S_SEARCH);
  assign moving = (state == S_MOVE_READ) || (state == S_MOVE_WAIT) ||
      (state == S_MOVE_BUILD) || (state == S_MOVE_WRITE) || (state == S_MOVE_STEP);

  // Take the key of a displaced entry from the row that was just read. Only its key is hashed.
  /* verilator lint_off UNUSEDSIGNAL */
  acl_rule_t                      job_rule;
  /* verilator lint_on UNUSEDSIGNAL */
  acl_key_t                       acl_hash_in;
  logic                           acl_hash_in_valid;
  logic      [HOST_HASH_IN_W-1:0] host_hash_in;
  logic                           host_hash_in_valid;

  always_comb begin
    if (wide) begin
      job_rule = unpack_v6_rule(acl_rows[job_way][1][job_slot].payload,
                                acl_rows[job_way][0][job_slot].payload);
    end else begin
      job_rule = unpack_v4_rule(acl_rows[job_way][0][job_slot].payload);
    end
  end

  assign acl_hash_in = searching ? job_rule.key : rule.key;
  assign acl_hash_in_valid = acl_hash_start || (searching && !op.host && job_valid);
  assign host_hash_in = searching ?
      {host_rows[job_way][job_slot].vrf, host_rows[job_way][job_slot].addr} :
      {cmd_q.vrf, cmd_q.addr};
  assign host_hash_in_valid = host_hash_start || (searching && op.host && job_valid);

  // Hash the masked key and the host key
  logic                                   acl_hash_valid;
  logic [ ACL_WAYS-1:0][ ACL_INDEX_W-1:0] acl_hash_bucket;
  logic                                   host_hash_valid;
  logic [HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_hash_bucket;

  fhd_aupd_hash #(
      .IN_W(ACL_KEY_W),
      .INDEX_W(ACL_INDEX_W),
      .SHIFT(ACL_BUCKET_SHIFT),
      .WAY0(fhd_h3_pkg::H3_ACL_WAY0),
      .WAY1(fhd_h3_pkg::H3_ACL_WAY1)
  ) u_acl_hash (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(acl_hash_in_valid),
      .in_data(acl_hash_in),
      .out_valid(acl_hash_valid),
      .bucket(acl_hash_bucket)
  );

  fhd_aupd_hash #(
      .IN_W(HOST_HASH_IN_W),
      .INDEX_W(HOST_INDEX_W),
      .SHIFT(HOST_BUCKET_SHIFT),
      .WAY0(fhd_h3_pkg::H3_HOST_WAY0),
      .WAY1(fhd_h3_pkg::H3_HOST_WAY1)
  ) u_host_hash (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(host_hash_in_valid),
      .in_data(host_hash_in),
      .out_valid(host_hash_valid),
      .bucket(host_hash_bucket)
  );

  // Search the stash once the hash has answered. The identity and refill searches run on the
  // captured buckets, and the refill search settles during the row reads, at least two cycles
  // before the place step uses it.
  logic                                                                 scan_valid;
  logic                                                                 scan_hit;
  logic         [STASH_INDEX_W-1:0]                                     scan_hit_index;
  logic                                                                 scan_free_found;
  logic         [STASH_INDEX_W-1:0]                                     scan_free_index;
  logic         [     ACL_WAYS-1:0]                                     refill_found;
  logic         [     ACL_WAYS-1:0][STASH_INDEX_W-1:0]                  refill_index;
  logic         [STASH_COUNT_W-1:0]                                     stash_used;
  stash_entry_t [STASH_ENTRIES-1:0]                                     stash_entries;
  logic         [STASH_ENTRIES-1:0]                                     stash_valid;
  logic         [STASH_ENTRIES-1:0][      TUPLE_W-1:0]                  stash_tuple;
  logic         [STASH_ENTRIES-1:0][     ACL_WAYS-1:0][ACL_INDEX_W-1:0] stash_bucket;
  range_ref_t   [STASH_ENTRIES-1:0]                                     stash_range0;
  range_ref_t   [STASH_ENTRIES-1:0]                                     stash_range1;
  logic         [STASH_INDEX_W-1:0]                                     refill_select;
  acl_rule_t                                                            stash_rule;

  // Take the fields the search compares from every entry, and whole rules through the read port
  assign stash_entries = stash.entries;

  for (genvar e = 0; e < STASH_ENTRIES; e++) begin : g_stash_entry
    assign stash_valid[e]  = stash_entries[e].valid;
    assign stash_tuple[e]  = stash_entries[e].tuple;
    assign stash_bucket[e] = stash_entries[e].bucket;
    assign stash_range0[e] = stash_entries[e].rule.range0;
    assign stash_range1[e] = stash_entries[e].rule.range1;
  end

  fhd_aupd_stash_scan u_stash_scan (
      .clk(clk),
      .rst_n(rst_n),
      .start(acl_hash_start),
      .tuple(cmd_q.tuple),
      .key(rule.key),
      .range0(rule.range0),
      .range1(rule.range1),
      .bucket(acl_bucket),
      .entry_valid(stash_valid),
      .entry_tuple(stash_tuple),
      .entry_bucket(stash_bucket),
      .entry_range0(stash_range0),
      .entry_range1(stash_range1),
      .read_req(stash.rd_req),
      .read_index(stash.rd_index),
      .read_valid(stash.rd_valid),
      .read_rule(stash.rd_rule),
      .refill_select(refill_select),
      .out_valid(scan_valid),
      .hit(scan_hit),
      .hit_index(scan_hit_index),
      .free_found(scan_free_found),
      .free_index(scan_free_index),
      .refill_found(refill_found),
      .refill_index(refill_index),
      .used_count(stash_used),
      .entry_rule(stash_rule)
  );

  assign stat.stash_used = stash_used;

  // Sequence the command
  fhd_aupd_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .fence_open(fence_open),
      .tuples(cfg.tuples),
      .cmd_tuple(cmd_q.tuple),
      .cmd_family(cmd_q.family),
      .cmd_enable(cmd_q.enable),
      .op(op),
      .host_hash_valid(host_hash_valid),
      .scan_valid(scan_valid),
      .acl_target(acl_target),
      .acl_ack(acl_ack),
      .acl_rvalid(acl_rvalid),
      .host_ack(host_ack),
      .host_rvalid(host_rvalid),
      .stash_ack(stash.wr_ack),
      .found(found),
      .slot_free(slot_free),
      .in_table(in_table),
      .place_way(place_way),
      .refill_here(refill_here),
      .search_finished(search_finished),
      .search_found(search_found),
      .stash_free_found(stash_free_found),
      .path_way(path_way),
      .path_root(path_root),
      .state(state),
      .acl_hash_start(acl_hash_start),
      .host_hash_start(host_hash_start),
      .acl_read_pending(acl_read_pending),
      .acl_write_pending(acl_write_pending),
      .host_read_pending(host_read_pending),
      .host_write_pending(host_write_pending),
      .publishing(publishing),
      .refill(refill),
      .write_open(write_open),
      .acl_search(acl_search),
      .host_search(host_search),
      .cmd_publish(cmd_publish),
      .tuple_we(tuple_we),
      .range_we(range_we),
      .stash_wr_req(stash_wr_req),
      .stash_wr_ack(stash_wr_ack),
      .search_start(search_start),
      .path_next(path_next),
      .cmd_ready(cmd_ready),
      .cmd_done(cmd_done),
      .rule_family_bad(rule_family_bad),
      .mask_bad(mask_bad),
      .mask_busy(mask_busy)
  );

  // Capture the command and rows, and build the rows to write
  fhd_aupd_rows u_rows (
      .clk(clk),
      .state(state),
      .cmd_in(cmd_in),
      .tuples(cfg.tuples),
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
      .cmd(cmd_q),
      .op(op),
      .wide(wide),
      .rule(rule),
      .acl_target(acl_target),
      .status(cmd_status),
      .detail(cmd_detail),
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

  // Search for a path of moves when both buckets are full
  fhd_aupd_path u_path (
      .clk(clk),
      .rst_n(rst_n),
      .start(search_start),
      .host(op.host),
      .tuple(cmd_q.tuple),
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
      .read_req(search_read_req),
      .read_index(search_read_index),
      .job_valid(job_valid),
      .job_way(job_way),
      .job_slot(job_slot),
      .finished(search_finished),
      .found(search_found),
      .moves(search_moves),
      .reads(search_reads),
      .path_way(path_way),
      .path_slot(path_slot),
      .path_root(path_root),
      .path_leaf(path_leaf),
      .source_slot(source_slot),
      .move_index(move_index),
      .acl_free(acl_free)
  );

  // Drive the bank requests. Only the publishing write waits for the fence, because a refill
  // move changes no lookup result.
  for (genvar b = 0; b < ACL_BANKS; b++) begin : g_acl_request
    assign acl_req[b] = acl_read_pending[b] || (acl_search[b] && search_read_req[b%ACL_WAYS]) ||
        (acl_write_pending[b] && write_open);
    assign acl_we[b] = acl_write_pending[b];
    assign acl_addr[b] = searching ? ACL_INDEX_W'(search_read_index[b%ACL_WAYS]) :
        (moving ? ACL_INDEX_W'(move_index[b%ACL_WAYS]) : acl_bucket[b%ACL_WAYS]);
    assign acl_wdata[b] = acl_write_rows[wide?((b/ACL_WAYS)%2) : 0];
  end

  for (genvar w = 0; w < HOST_WAYS; w++) begin : g_host_request
    assign host_req[w] = host_read_pending[w] || (host_search[w] && search_read_req[w]) ||
        (host_write_pending[w] && write_open);
    assign host_we[w] = host_write_pending[w];
    assign host_addr[w] = searching ? search_read_index[w] :
        (moving ? move_index[w] : host_bucket[w]);
    assign host_wdata[w] = host_write_row;
  end

  // Write the stash and the configuration
  assign stash_wr_entry = stash_clear ? '0 : '{
          valid: 1'b1,
          tuple: cmd_q.tuple,
          bucket: acl_bucket,
          mask: cfg.tuples[cmd_q.tuple].mask,
          rule: rule
      };
  assign stash.wr_req = stash_wr_req;
  assign stash.wr_index = stash_index;
  assign stash.wr_entry = stash_wr_entry;

  assign cfg.tuple_we = tuple_we;
  assign cfg.tuple_index = cmd_q.tuple;
  assign cfg.tuple_value = cmd_q.enable ?
      '{valid: 1'b1, family: cmd_q.family, mask: cmd_q.mask}
      : '0;
  assign cfg.range_we = range_we;
  assign cfg.range_index = cmd_q.range_index;
  assign cfg.range_value = cmd_q.range;

endmodule

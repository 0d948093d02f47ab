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

  localparam int unsigned RULE_COUNT_W = $clog2(
      ACL_ROWS * ACL_WAYS * ACL_SLOTS + STASH_ENTRIES + 1
  );
  localparam int unsigned DRAIN_W = $clog2(ACL_DRAIN);
  localparam logic [ACL_BANKS-1:0] WAY0_BANKS = {(ACL_BANKS / 2) {2'b01}};
  localparam logic [DRAIN_W-1:0] DRAIN_LAST = DRAIN_W'(ACL_DRAIN - 1);

  typedef enum logic [4:0] {
    S_IDLE,
    S_CHECK,
    S_HASH,
    S_READ,
    S_MATCH,
    S_PLACE,
    S_SEARCH,
    S_MOVE_READ,
    S_MOVE_WAIT,
    S_MOVE_BUILD,
    S_MOVE_WRITE,
    S_WRITE,
    S_REFILL,
    S_STASH,
    S_CONFIG,
    S_DRAIN,
    S_FINISH
  } state_e;

  // Command port
  logic                                               cmd_valid;
  logic                                               cmd_ready;
  cmd_t                                               cmd_in;
  logic                                               cmd_done;
  status_e                                            cmd_status;
  logic         [     DETAIL_W-1:0]                   cmd_detail;
  logic                                               fence_open;
  logic                                               cmd_publish;

  // Table ports
  logic         [    ACL_BANKS-1:0]                   acl_req;
  logic         [    ACL_BANKS-1:0]                   acl_we;
  logic         [    ACL_BANKS-1:0][ ACL_INDEX_W-1:0] acl_addr;
  acl_row_t     [    ACL_BANKS-1:0]                   acl_wdata;
  logic         [    ACL_BANKS-1:0]                   acl_ack;
  logic         [    ACL_BANKS-1:0]                   acl_rvalid;
  acl_row_t     [    ACL_BANKS-1:0]                   acl_rdata;
  logic         [    HOST_WAYS-1:0]                   host_req;
  logic         [    HOST_WAYS-1:0]                   host_we;
  logic         [    HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_addr;
  host_row_t    [    HOST_WAYS-1:0]                   host_wdata;
  logic         [    HOST_WAYS-1:0]                   host_ack;
  logic         [    HOST_WAYS-1:0]                   host_rvalid;
  host_row_t    [    HOST_WAYS-1:0]                   host_rdata;
  logic                                               stash_wr_req;
  logic                                               stash_wr_ack;
  stash_entry_t                                       stash_wr_entry;
  logic                                               tuple_we;
  logic                                               range_we;

  // Control state
  state_e                                             state_q;
  logic                                               acl_hash_start_q;
  logic                                               host_hash_start_q;
  logic         [    ACL_BANKS-1:0]                   acl_read_pending_q;
  logic         [    ACL_BANKS-1:0]                   acl_outstanding_q;
  logic         [    ACL_BANKS-1:0]                   acl_write_pending_q;
  logic         [    HOST_WAYS-1:0]                   host_read_pending_q;
  logic         [    HOST_WAYS-1:0]                   host_outstanding_q;
  logic         [    HOST_WAYS-1:0]                   host_write_pending_q;
  logic                                               stash_pending_q;
  logic                                               publishing_q;
  logic                                               refill_q;
  logic         [      DRAIN_W-1:0]                   drain_count_q;
  logic         [   ACL_TUPLES-1:0][RULE_COUNT_W-1:0] rule_count_q;

  // Command registers. The tag and the prefix length go unused, hence the waiver.
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_t                                               cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                               wide_q;
  acl_rule_t                                          rule_q;
  logic         [    ACL_BANKS-1:0]                   acl_target_q;
  status_e                                            status_q;
  logic         [     DETAIL_W-1:0]                   detail_q;

  // Search results and rows to write
  logic         [     ACL_WAYS-1:0][ ACL_INDEX_W-1:0] acl_bucket_q;
  logic         [    HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_bucket_q;
  logic                                               stash_hit_q;
  logic         [STASH_INDEX_W-1:0]                   stash_hit_index_q;
  logic                                               stash_free_found_q;
  logic         [STASH_INDEX_W-1:0]                   stash_free_index_q;
  acl_row_t     [     ACL_WAYS-1:0][             1:0] acl_rows_q;
  host_row_t    [    HOST_WAYS-1:0]                   host_rows_q;
  logic         [     ACL_WAYS-1:0][   ACL_SLOTS-1:0] acl_match_q;
  logic         [     ACL_WAYS-1:0][   ACL_SLOTS-1:0] acl_occupied_q;
  logic         [    HOST_WAYS-1:0][  HOST_SLOTS-1:0] host_match_q;
  logic         [    HOST_WAYS-1:0][  HOST_SLOTS-1:0] host_occupied_q;
  acl_row_t     [              1:0]                   acl_write_rows_q;
  host_row_t                                          host_write_row_q;
  logic                                               write_slot_q;
  logic         [STASH_INDEX_W-1:0]                   refill_index_q;
  logic         [STASH_INDEX_W-1:0]                   stash_index_q;
  logic                                               stash_clear_q;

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

  // Decode the opcode
  logic is_acl_insert;
  logic is_acl_delete;
  logic is_host_insert;
  logic is_host_replace;
  logic is_host_delete;
  logic is_tuple_mask;
  logic is_range_write;
  logic is_host;
  logic is_insert;

  assign is_acl_insert = (cmd_q.opcode == OP_ACL_INSERT);
  assign is_acl_delete = (cmd_q.opcode == OP_ACL_DELETE);
  assign is_host_insert = (cmd_q.opcode == OP_HOST_INSERT);
  assign is_host_replace = (cmd_q.opcode == OP_HOST_REPLACE);
  assign is_host_delete = (cmd_q.opcode == OP_HOST_DELETE);
  assign is_tuple_mask = (cmd_q.opcode == OP_TUPLE_MASK);
  assign is_range_write = (cmd_q.opcode == OP_RANGE_WRITE);
  assign is_host = is_host_insert || is_host_replace || is_host_delete;
  assign is_insert = is_acl_insert || is_host_insert;

  // Look up the named tuple and its pair
  tuple_cfg_t [ACL_TUPLES-1:0] tuples;
  tuple_cfg_t                  named_cfg;
  logic       [   TUPLE_W-1:0] lower_tuple;
  logic       [   TUPLE_W-1:0] upper_tuple;
  logic                        claimed;
  logic                        rule_family_bad;
  logic                        mask_wide;
  logic                        mask_bad;
  logic                        mask_busy;

  assign tuples = cfg.tuples;
  assign lower_tuple = {cmd_q.tuple[TUPLE_W-1:1], 1'b0};
  assign upper_tuple = {cmd_q.tuple[TUPLE_W-1:1], 1'b1};
  assign named_cfg = tuples[cmd_q.tuple];
  assign claimed = cmd_q.tuple[0] && tuples[lower_tuple].valid &&
      (tuples[lower_tuple].family == FAMILY_V6);

  assign rule_family_bad = !named_cfg.valid || (named_cfg.family != cmd_q.family) || claimed;

  assign mask_wide = cmd_q.enable && (cmd_q.family == FAMILY_V6);
  assign mask_bad = (mask_wide && cmd_q.tuple[0]) || claimed;
  assign mask_busy = (rule_count_q[cmd_q.tuple] != '0) ||
      (mask_wide && (tuples[upper_tuple].valid || (rule_count_q[upper_tuple] != '0)));

  // Mask the rule key. An IPv4 rule keeps only the low address bits that a slot can hold.
  acl_key_t  rule_key;
  acl_rule_t masked_rule;
  logic      rule_wide;

  always_comb begin
    rule_key = cmd_q.rule.key;
    if (cmd_q.family == FAMILY_V4) begin
      rule_key.src[ADDR_W-1:V4_ADDR_W] = '0;
      rule_key.dst[ADDR_W-1:V4_ADDR_W] = '0;
    end
    masked_rule = cmd_q.rule;
    masked_rule.key = rule_key & named_cfg.mask;
  end

  assign rule_wide = (cmd_q.family == FAMILY_V6);

  // Search and move phases
  logic                                     searching;
  logic                                     moving;
  logic                                     search_start;
  logic [SEARCH_WAYS-1:0]                   search_read_req;
  logic [SEARCH_WAYS-1:0][    BUCKET_W-1:0] search_read_index;
  logic [SEARCH_WAYS-1:0]                   search_read_ack;
  logic [SEARCH_WAYS-1:0]                   search_read_rvalid;
  logic [SEARCH_WAYS-1:0][SEARCH_SLOTS-1:0] search_row_used;
  logic                                     job_valid;
  logic                                     job_way;
  logic                                     job_slot;
  logic                                     child_valid;
  logic [SEARCH_WAYS-1:0][    BUCKET_W-1:0] child_bucket;
  logic                                     search_finished;
  logic                                     search_found;
  logic [    MOVES_W-1:0]                   search_moves;
  logic [    READS_W-1:0]                   search_reads;
  logic                                     path_next;
  logic                                     path_way;
  logic [   BUCKET_W-1:0]                   path_index;
  logic                                     path_slot;
  logic                                     path_root;
  logic [   BUCKET_W-1:0]                   source_index;
  logic                                     source_slot;
  logic [SEARCH_WAYS-1:0][    BUCKET_W-1:0] move_index;

  assign searching = (state_q == S_SEARCH);
  assign moving = (state_q == S_MOVE_READ) || (state_q == S_MOVE_WAIT) ||
      (state_q == S_MOVE_BUILD) || (state_q == S_MOVE_WRITE);

  // Take the key of a displaced entry from the row that was just read. Only its key is hashed.
  /* verilator lint_off UNUSEDSIGNAL */
  acl_rule_t                      job_rule;
  /* verilator lint_on UNUSEDSIGNAL */
  acl_key_t                       acl_hash_in;
  logic                           acl_hash_in_valid;
  logic      [HOST_HASH_IN_W-1:0] host_hash_in;
  logic                           host_hash_in_valid;

  always_comb begin
    if (wide_q) begin
      job_rule = unpack_v6_rule(acl_rows_q[job_way][1][job_slot].payload,
                                acl_rows_q[job_way][0][job_slot].payload);
    end else begin
      job_rule = unpack_v4_rule(acl_rows_q[job_way][0][job_slot].payload);
    end
  end

  assign acl_hash_in = searching ? job_rule.key : rule_q.key;
  assign acl_hash_in_valid = acl_hash_start_q || (searching && !is_host && job_valid);
  assign host_hash_in = searching ?
      {host_rows_q[job_way][job_slot].vrf, host_rows_q[job_way][job_slot].addr} :
      {cmd_q.vrf, cmd_q.addr};
  assign host_hash_in_valid = host_hash_start_q || (searching && is_host && job_valid);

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

  // Search the stash alongside the hash. The refill search runs on the captured buckets and
  // settles during the row reads, at least two cycles before the place step uses it.
  logic                                                scan_valid;
  logic                                                scan_hit;
  logic         [STASH_INDEX_W-1:0]                    scan_hit_index;
  logic                                                scan_free_found;
  logic         [STASH_INDEX_W-1:0]                    scan_free_index;
  logic         [     ACL_WAYS-1:0]                    refill_found;
  logic         [     ACL_WAYS-1:0][STASH_INDEX_W-1:0] refill_index;
  logic         [STASH_COUNT_W-1:0]                    stash_used;
  stash_entry_t [STASH_ENTRIES-1:0]                    stash_entries;

  assign stash_entries = stash.entries;

  fhd_aupd_stash_scan u_stash_scan (
      .clk(clk),
      .rst_n(rst_n),
      .start(acl_hash_start_q),
      .tuple(cmd_q.tuple),
      .key(rule_q.key),
      .range0(rule_q.range0),
      .range1(rule_q.range1),
      .bucket(acl_bucket_q),
      .entries(stash_entries),
      .out_valid(scan_valid),
      .hit(scan_hit),
      .hit_index(scan_hit_index),
      .free_found(scan_free_found),
      .free_index(scan_free_index),
      .refill_found(refill_found),
      .refill_index(refill_index),
      .used_count(stash_used)
  );

  assign stat.stash_used = stash_used;

  // Compare the candidate rows
  logic [ ACL_WAYS-1:0][ ACL_SLOTS-1:0] acl_match;
  logic [ ACL_WAYS-1:0][ ACL_SLOTS-1:0] acl_occupied;
  logic [HOST_WAYS-1:0][HOST_SLOTS-1:0] host_match;
  logic [HOST_WAYS-1:0][HOST_SLOTS-1:0] host_occupied;

  fhd_aupd_acl_slots u_acl_slots (
      .wide(wide_q),
      .key(rule_q.key),
      .range0(rule_q.range0),
      .range1(rule_q.range1),
      .rows(acl_rows_q),
      .match(acl_match),
      .occupied(acl_occupied)
  );

  always_comb begin
    for (int unsigned w = 0; w < HOST_WAYS; w++) begin
      for (int unsigned s = 0; s < HOST_SLOTS; s++) begin
        host_occupied[w][s] = host_rows_q[w][s].valid;
        host_match[w][s] = host_rows_q[w][s].valid && (host_rows_q[w][s].vrf == cmd_q.vrf) &&
            (host_rows_q[w][s].addr == cmd_q.addr);
      end
    end
  end

  // Search for a path of moves when both buckets are full
  localparam logic [SEARCH_WAYS-1:0][ACL_BANKS-1:0] WAY_BANKS = {~WAY0_BANKS, WAY0_BANKS};

  for (genvar w = 0; w < SEARCH_WAYS; w++) begin : g_search_port
    assign search_read_ack[w] = is_host ? host_ack[w] : |(acl_ack & acl_target_q & WAY_BANKS[w]);
    assign search_read_rvalid[w] = is_host ? host_rvalid[w] :
        |(acl_rvalid & acl_target_q & WAY_BANKS[w]);
    assign search_row_used[w] = is_host ? host_occupied[w] : acl_occupied[w];
    assign child_bucket[w] = is_host ? BUCKET_W'(host_hash_bucket[w]) :
        BUCKET_W'(acl_hash_bucket[w]);
    assign move_index[w] = (path_way == 1'(w)) ? path_index : source_index;
  end

  assign child_valid = is_host ? host_hash_valid : acl_hash_valid;

  fhd_aupd_search u_search (
      .clk(clk),
      .rst_n(rst_n),
      .start(search_start),
      .root(is_host ? {BUCKET_W'(host_bucket_q[1]), BUCKET_W'(host_bucket_q[0])} :
          {BUCKET_W'(acl_bucket_q[1]), BUCKET_W'(acl_bucket_q[0])}),
      .read_req(search_read_req),
      .read_index(search_read_index),
      .read_ack(search_read_ack),
      .read_rvalid(search_read_rvalid),
      .row_used(search_row_used),
      .job_valid(job_valid),
      .job_way(job_way),
      .job_slot(job_slot),
      .child_valid(child_valid),
      .child_bucket(child_bucket),
      .finished(search_finished),
      .found(search_found),
      .moves(search_moves),
      .reads(search_reads),
      .path_next(path_next),
      .path_way(path_way),
      .path_index(path_index),
      .path_slot(path_slot),
      .path_root(path_root),
      .source_index(source_index),
      .source_slot(source_slot)
  );

  // Pick a free slot for an insert, or the matching slot otherwise, way 0 first
  logic [1:0][1:0] free_slots;
  logic [1:0][1:0] match_slots;
  logic [1:0][1:0] target_slots;
  logic            found;
  logic            in_table;
  logic            place_way;
  logic            place_slot;
  logic            slot_free;
  logic            refill_here;

  always_comb begin
    if (is_host) begin
      free_slots = ~host_occupied_q;
      match_slots = host_match_q;
      found = |host_match_q;
    end else begin
      free_slots = ~acl_occupied_q;
      match_slots = acl_match_q;
      found = (|acl_match_q) || stash_hit_q;
    end
    target_slots = is_insert ? free_slots : match_slots;
    slot_free = |free_slots;
    in_table = |match_slots;
    place_way = ~|target_slots[0];
    // Fill the emptier bucket first, because balanced buckets leave the search more free slots
    if (is_insert && (&free_slots[1]) && !(&free_slots[0])) begin
      place_way = 1'b1;
    end
    place_slot  = ~target_slots[place_way][0];
    refill_here = is_acl_delete && refill_found[place_way];
  end

  // Build the slot contents for each command
  logic       [ACL_RULE_W-1:0] rule_bits;
  acl_rule_t                   refill_rule;
  logic       [ACL_RULE_W-1:0] refill_bits;
  acl_slot_t  [           1:0] new_acl_slot;
  acl_slot_t  [           1:0] refill_acl_slot;
  host_slot_t                  new_host_slot;

  assign rule_bits   = rule_q;
  assign refill_rule = stash_entries[refill_index_q].rule;
  assign refill_bits = refill_rule;

  always_comb begin
    if (wide_q) begin
      new_acl_slot[0] = '{valid: 1'b1, payload: rule_bits[ACL_PAYLOAD_W-1:0]};
      refill_acl_slot[0] = '{valid: 1'b1, payload: refill_bits[ACL_PAYLOAD_W-1:0]};
    end else begin
      new_acl_slot[0] = '{valid: 1'b1, payload: pack_v4_rule(rule_q)};
      refill_acl_slot[0] = '{valid: 1'b1, payload: pack_v4_rule(refill_rule)};
    end
    new_acl_slot[1] = '{valid: 1'b1, payload: rule_bits[ACL_RULE_W-1:ACL_PAYLOAD_W]};
    refill_acl_slot[1] = '{valid: 1'b1, payload: refill_bits[ACL_RULE_W-1:ACL_PAYLOAD_W]};
    new_host_slot = '{valid: 1'b1, vrf: cmd_q.vrf, addr: cmd_q.addr, next_hop: cmd_q.next_hop};
    if (is_host_delete) begin
      new_host_slot = '0;
    end
    if (is_acl_delete) begin
      new_acl_slot = '0;
    end
  end

  // Drive the bank requests. Only the publishing write waits for the fence, because a refill
  // move changes no lookup result.
  for (genvar b = 0; b < ACL_BANKS; b++) begin : g_acl_request
    assign acl_req[b] = acl_read_pending_q[b] ||
        (searching && !is_host && acl_target_q[b] && search_read_req[b%ACL_WAYS]) ||
        (acl_write_pending_q[b] && (fence_open || !publishing_q));
    assign acl_we[b] = acl_write_pending_q[b];
    assign acl_addr[b] = searching ? ACL_INDEX_W'(search_read_index[b%ACL_WAYS]) :
        (moving ? ACL_INDEX_W'(move_index[b%ACL_WAYS]) : acl_bucket_q[b%ACL_WAYS]);
    assign acl_wdata[b] = acl_write_rows_q[wide_q?((b/ACL_WAYS)%2) : 0];
  end

  for (genvar w = 0; w < HOST_WAYS; w++) begin : g_host_request
    assign host_req[w] = host_read_pending_q[w] || (searching && is_host && search_read_req[w]) ||
        (host_write_pending_q[w] && (fence_open || !publishing_q));
    assign host_we[w] = host_write_pending_q[w];
    assign host_addr[w] = searching ? search_read_index[w] :
        (moving ? move_index[w] : host_bucket_q[w]);
    assign host_wdata[w] = host_write_row_q;
  end

  // Write the stash and the configuration
  assign stash_wr_req = stash_pending_q && (fence_open || !publishing_q);
  assign stash_wr_ack = stash.wr_ack && stash_pending_q;
  assign stash_wr_entry = stash_clear_q ? '0 : '{
          valid: 1'b1,
          tuple: cmd_q.tuple,
          bucket: acl_bucket_q,
          rule: rule_q
      };
  assign stash.wr_req = stash_wr_req;
  assign stash.wr_index = stash_index_q;
  assign stash.wr_entry = stash_wr_entry;

  assign tuple_we = (state_q == S_CONFIG) && is_tuple_mask && fence_open;
  assign range_we = (state_q == S_CONFIG) && is_range_write && fence_open;
  assign cfg.tuple_we = tuple_we;
  assign cfg.tuple_index = cmd_q.tuple;
  assign cfg.tuple_value = cmd_q.enable ?
      '{valid: 1'b1, family: cmd_q.family, mask: cmd_q.mask}
      : '0;
  assign cfg.range_we = range_we;
  assign cfg.range_index = cmd_q.range_index;
  assign cfg.range_value = cmd_q.range;

  // Publish on the single write that lookups can tell apart
  logic [ACL_BANKS-1:0] acl_write_ack;
  logic [HOST_WAYS-1:0] host_write_ack;
  logic                 write_last;
  logic                 table_publish;

  assign acl_write_ack = acl_ack & acl_write_pending_q;
  assign host_write_ack = host_ack & host_write_pending_q;
  assign write_last = ((acl_write_pending_q != '0) || (host_write_pending_q != '0)) &&
      ((acl_write_pending_q & ~acl_ack) == '0) && ((host_write_pending_q & ~host_ack) == '0);
  assign table_publish = publishing_q && ((|acl_write_ack) || (|host_write_ack) || stash_wr_ack);
  assign cmd_publish = table_publish || tuple_we || range_we;

  assign search_start = (state_q == S_PLACE) && is_insert && !found && !slot_free;
  assign path_next = (state_q == S_MOVE_WRITE) && write_last && !path_root;

  assign cmd_ready = (state_q == S_IDLE);
  assign cmd_done = (state_q == S_FINISH);
  assign cmd_status = status_q;
  assign cmd_detail = detail_q;

  // Sequence the command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      acl_hash_start_q <= 1'b0;
      host_hash_start_q <= 1'b0;
      acl_read_pending_q <= '0;
      acl_outstanding_q <= '0;
      acl_write_pending_q <= '0;
      host_read_pending_q <= '0;
      host_outstanding_q <= '0;
      host_write_pending_q <= '0;
      stash_pending_q <= 1'b0;
      publishing_q <= 1'b0;
      refill_q <= 1'b0;
      drain_count_q <= '0;
      rule_count_q <= '0;
    end else begin
      acl_hash_start_q <= 1'b0;
      host_hash_start_q <= 1'b0;
      acl_read_pending_q <= acl_read_pending_q & ~acl_ack;
      acl_outstanding_q <= acl_outstanding_q & ~acl_rvalid;
      acl_write_pending_q <= acl_write_pending_q & ~acl_ack;
      host_read_pending_q <= host_read_pending_q & ~host_ack;
      host_outstanding_q <= host_outstanding_q & ~host_rvalid;
      host_write_pending_q <= host_write_pending_q & ~host_ack;
      if (stash_wr_ack) begin
        stash_pending_q <= 1'b0;
      end

      // Count rules as they become visible or vanish
      if (table_publish && is_acl_insert) begin
        rule_count_q[cmd_q.tuple] <= rule_count_q[cmd_q.tuple] + 1'b1;
      end else if (table_publish && is_acl_delete) begin
        rule_count_q[cmd_q.tuple] <= rule_count_q[cmd_q.tuple] - 1'b1;
      end

      case (state_q)
        S_IDLE: begin
          if (cmd_valid) begin
            state_q <= S_CHECK;
          end
        end

        S_CHECK: begin
          if (is_acl_insert || is_acl_delete) begin
            if (rule_family_bad) begin
              state_q <= S_FINISH;
            end else begin
              acl_hash_start_q <= 1'b1;
              state_q <= S_HASH;
            end
          end else if (is_host) begin
            host_hash_start_q <= 1'b1;
            state_q <= S_HASH;
          end else if (is_tuple_mask) begin
            state_q <= (mask_bad || mask_busy) ? S_FINISH : S_CONFIG;
          end else if (is_range_write) begin
            state_q <= S_CONFIG;
          end else begin
            state_q <= S_FINISH;
          end
        end

        S_HASH: begin
          if (is_host && host_hash_valid) begin
            host_read_pending_q <= '1;
            host_outstanding_q <= '1;
            state_q <= S_READ;
          end else if (!is_host && acl_hash_valid && scan_valid) begin
            acl_read_pending_q <= acl_target_q;
            acl_outstanding_q <= acl_target_q;
            state_q <= S_READ;
          end
        end

        S_READ: begin
          if ((acl_outstanding_q & ~acl_rvalid) == '0 && (host_outstanding_q & ~host_rvalid) == '0) begin
            state_q <= S_MATCH;
          end
        end

        S_MATCH: begin
          state_q <= S_PLACE;
        end

        S_PLACE: begin
          refill_q <= refill_here;
          if (is_insert ? found : !found) begin
            state_q <= S_FINISH;
          end else if (is_insert ? slot_free : in_table) begin
            publishing_q <= 1'b1;
            if (is_host) begin
              host_write_pending_q <= place_way ? 2'b10 : 2'b01;
            end else begin
              acl_write_pending_q <= acl_target_q & (place_way ? ~WAY0_BANKS : WAY0_BANKS);
            end
            state_q <= S_WRITE;
          end else if (is_insert) begin
            state_q <= S_SEARCH;
          end else begin
            publishing_q <= 1'b1;
            stash_pending_q <= 1'b1;
            state_q <= S_STASH;
          end
        end

        // Fall back to the stash, or refuse, when no path was found
        S_SEARCH: begin
          if (search_finished) begin
            if (search_found) begin
              state_q <= S_MOVE_READ;
            end else if (is_acl_insert && stash_free_found_q) begin
              publishing_q <= 1'b1;
              stash_pending_q <= 1'b1;
              state_q <= S_STASH;
            end else begin
              state_q <= S_FINISH;
            end
          end
        end

        // Read the bucket to write and the bucket its new entry comes from
        S_MOVE_READ: begin
          if (is_host) begin
            host_read_pending_q <= HOST_WAYS'(1) << path_way;
            host_outstanding_q  <= HOST_WAYS'(1) << path_way;
            if (!path_root) begin
              host_read_pending_q <= '1;
              host_outstanding_q  <= '1;
            end
          end else begin
            acl_read_pending_q <= acl_target_q & (WAY_BANKS[path_way] |
                (path_root ? '0 : WAY_BANKS[!path_way]));
            acl_outstanding_q <= acl_target_q & (WAY_BANKS[path_way] |
                (path_root ? '0 : WAY_BANKS[!path_way]));
          end
          state_q <= S_MOVE_WAIT;
        end

        S_MOVE_WAIT: begin
          if ((acl_outstanding_q & ~acl_rvalid) == '0 && (host_outstanding_q & ~host_rvalid) == '0) begin
            state_q <= S_MOVE_BUILD;
          end
        end

        // Only the write of the new entry at the root publishes
        S_MOVE_BUILD: begin
          publishing_q <= path_root;
          if (is_host) begin
            host_write_pending_q <= HOST_WAYS'(1) << path_way;
          end else begin
            acl_write_pending_q <= acl_target_q & WAY_BANKS[path_way];
          end
          state_q <= S_MOVE_WRITE;
        end

        S_MOVE_WRITE: begin
          if (write_last) begin
            state_q <= path_root ? S_FINISH : S_MOVE_READ;
          end
        end

        // Refill the slot that a delete freed from the stash, writing the table before clearing
        // the stash entry so that the rule stays findable
        S_WRITE: begin
          if (write_last) begin
            if (refill_q) begin
              // Write the same banks again, now with the refilled rows
              publishing_q <= 1'b0;
              acl_write_pending_q <= acl_write_pending_q;
              state_q <= S_REFILL;
            end else begin
              state_q <= S_FINISH;
            end
          end
        end

        S_REFILL: begin
          if (write_last) begin
            stash_pending_q <= 1'b1;
            state_q <= S_STASH;
          end
        end

        S_STASH: begin
          if (stash_wr_ack) begin
            state_q <= S_FINISH;
          end
        end

        S_CONFIG: begin
          if (tuple_we) begin
            drain_count_q <= DRAIN_LAST;
            state_q <= S_DRAIN;
          end else if (range_we) begin
            state_q <= S_FINISH;
          end
        end

        S_DRAIN: begin
          if (drain_count_q == '0) begin
            state_q <= S_FINISH;
          end else begin
            drain_count_q <= drain_count_q - 1'b1;
          end
        end

        S_FINISH: begin
          publishing_q <= 1'b0;
          refill_q <= 1'b0;
          state_q <= S_IDLE;
        end

        default: begin
          state_q <= S_IDLE;
        end
      endcase
    end
  end

  // Capture the command, the rows and the outcome
  always_ff @(posedge clk) begin
    case (state_q)
      S_IDLE: begin
        cmd_q <= cmd_in;
        detail_q <= '0;
        status_q <= ST_OK;
      end

      S_CHECK: begin
        wide_q <= rule_wide;
        rule_q <= masked_rule;
        acl_target_q <= rule_wide ? (ACL_BANKS'(4'b1111) << {cmd_q.tuple, 1'b0}) :
            (ACL_BANKS'(2'b11) << {cmd_q.tuple, 1'b0});
        if (is_acl_insert || is_acl_delete) begin
          status_q <= rule_family_bad ? ST_BAD_TUPLE : ST_OK;
        end else if (is_tuple_mask) begin
          status_q <= mask_bad ? ST_BAD_TUPLE : (mask_busy ? ST_TUPLE_BUSY : ST_OK);
        end else if (!is_host && !is_range_write) begin
          status_q <= ST_BAD_OPCODE;
        end
      end

      S_HASH: begin
        acl_bucket_q <= acl_hash_bucket;
        host_bucket_q <= host_hash_bucket;
        stash_hit_q <= scan_hit;
        stash_hit_index_q <= scan_hit_index;
        stash_free_found_q <= scan_free_found;
        stash_free_index_q <= scan_free_index;
      end

      S_READ, S_SEARCH, S_MOVE_WAIT: begin
        for (int unsigned b = 0; b < ACL_BANKS; b++) begin
          if (acl_rvalid[b] && acl_target_q[b]) begin
            acl_rows_q[b%ACL_WAYS][wide_q?((b/ACL_WAYS)%2) : 0] <= acl_rdata[b];
          end
        end
        for (int unsigned w = 0; w < HOST_WAYS; w++) begin
          if (host_rvalid[w]) begin
            host_rows_q[w] <= host_rdata[w];
          end
        end
        if (searching && search_finished) begin
          if (search_found) begin
            detail_q[DETAIL_MOVES_LSB+:DETAIL_MOVES_W] <= search_moves;
          end else if (is_acl_insert && stash_free_found_q) begin
            detail_q[DETAIL_STASH] <= 1'b1;
          end else begin
            status_q <= ST_TABLE_FULL;
          end
        end
      end

      // Move the parent's entry in, or the new entry at the root
      S_MOVE_BUILD: begin
        for (int unsigned h = 0; h < 2; h++) begin
          acl_write_rows_q[h] <= acl_rows_q[path_way][h];
          acl_write_rows_q[h][path_slot] <= path_root ? new_acl_slot[h] :
              acl_rows_q[!path_way][h][source_slot];
        end
        host_write_row_q <= host_rows_q[path_way];
        host_write_row_q[path_slot] <= path_root ? new_host_slot :
            host_rows_q[!path_way][source_slot];
      end

      S_MATCH: begin
        acl_match_q <= acl_match;
        acl_occupied_q <= acl_occupied;
        host_match_q <= host_match;
        host_occupied_q <= host_occupied;
      end

      S_PLACE: begin
        write_slot_q   <= place_slot;
        refill_index_q <= refill_index[place_way];
        stash_clear_q  <= is_acl_delete;
        stash_index_q  <= is_acl_delete ? stash_hit_index_q : stash_free_index_q;
        for (int unsigned h = 0; h < 2; h++) begin
          acl_write_rows_q[h] <= acl_rows_q[place_way][h];
          acl_write_rows_q[h][place_slot] <= new_acl_slot[h];
        end
        host_write_row_q <= host_rows_q[place_way];
        if (is_host_replace) begin
          host_write_row_q[place_slot].next_hop <= cmd_q.next_hop;
        end else begin
          host_write_row_q[place_slot] <= new_host_slot;
        end
        if (is_insert && found) begin
          status_q <= ST_EXISTS;
        end else if (!is_insert && !found) begin
          status_q <= ST_NOT_FOUND;
        end
      end

      S_WRITE: begin
        if (write_last && refill_q) begin
          for (int unsigned h = 0; h < 2; h++) begin
            acl_write_rows_q[h][write_slot_q] <= refill_acl_slot[h];
          end
          stash_index_q <= refill_index_q;
        end
      end

      // Hold the captured values
      S_REFILL, S_STASH, S_CONFIG, S_DRAIN, S_FINISH, S_MOVE_READ, S_MOVE_WRITE: begin
      end

      default: begin
      end
    endcase
  end

endmodule

// ACL update engine checks

module fhd_aupd_chk
  import fhd_pkg::*;
  import fhd_aupd_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               cmd_valid,
    input logic                                               cmd_ready,
    input logic                                               cmd_done,
    input status_e                                            cmd_status,
    // Only the move count of the detail is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         [     DETAIL_W-1:0]                   cmd_detail,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                               inserting,
    input logic                                               cmd_publish,
    input logic                                               fence_open,
    input logic                                               fence_seen,
    input logic                                               walk_way,
    input logic         [     BUCKET_W-1:0]                   walk_index,
    input logic         [     BUCKET_W-1:0]                   walk_source,
    input logic         [    ACL_BANKS-1:0]                   acl_req,
    input logic         [    ACL_BANKS-1:0]                   acl_we,
    input logic         [    ACL_BANKS-1:0][ ACL_INDEX_W-1:0] acl_addr,
    input acl_row_t     [    ACL_BANKS-1:0]                   acl_wdata,
    input logic         [    ACL_BANKS-1:0]                   acl_ack,
    input logic         [    ACL_BANKS-1:0]                   acl_rvalid,
    input acl_row_t     [    ACL_BANKS-1:0]                   acl_rdata,
    input logic         [    HOST_WAYS-1:0]                   host_req,
    input logic         [    HOST_WAYS-1:0]                   host_we,
    input logic         [    HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_addr,
    input host_row_t    [    HOST_WAYS-1:0]                   host_wdata,
    input logic         [    HOST_WAYS-1:0]                   host_ack,
    input logic         [    HOST_WAYS-1:0]                   host_rvalid,
    input host_row_t    [    HOST_WAYS-1:0]                   host_rdata,
    input logic                                               stash_wr_req,
    input logic                                               stash_wr_ack,
    input logic         [STASH_INDEX_W-1:0]                   stash_wr_index,
    input stash_entry_t                                       stash_wr_entry,
    input stash_entry_t [STASH_ENTRIES-1:0]                   stash_entries,
    input logic                                               stash_rd_req,
    input logic         [STASH_INDEX_W-1:0]                   stash_rd_index,
    input logic                                               stash_rd_valid,
    input logic                                               refill_take,
    input logic         [STASH_INDEX_W-1:0]                   refill_select,
    input acl_rule_t                                          refill_rule,
    input logic                                               publishing,
    input logic                                               searching,
    input logic                                               moving,
    input logic                                               search_finished,
    input logic         [      READS_W-1:0]                   search_reads,
    input logic                                               tuple_we,
    input logic                                               range_we,
    input logic         [STASH_COUNT_W-1:0]                   stash_used,
    input logic                                               acl_hash_valid,
    input logic                                               scan_valid,
    input logic                                               scan_hit,
    input logic         [STASH_INDEX_W-1:0]                   scan_hit_index,
    input logic         [      TUPLE_W-1:0]                   scan_tuple,
    // Rule ID, priority and action take no part in the identity
    /* verilator lint_off UNUSEDSIGNAL */
    input acl_rule_t                                          scan_rule,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [    ACL_BANKS-1:0][    ACL_ROWS-1:0] acl_free
);

  logic busy_q;
  logic published_q;

  // Track the command in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      published_q <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        busy_q <= 1'b1;
        published_q <= 1'b0;
      end else if (cmd_done) begin
        busy_q <= 1'b0;
      end
      if (cmd_publish) begin
        published_q <= 1'b1;
      end
    end
  end

  // Command handshake
  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ready |-> !busy_q);
  a_done_in_command :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |-> busy_q);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |=> !cmd_done);

  // Publication
  a_publish_in_command :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_publish |-> busy_q);
  a_publish_once :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_publish |-> !published_q);
  a_publish_fence :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_publish |-> fence_open);
  // The publish pulse follows the grant of the publishing write by one cycle, and comes with a
  // configuration write
  a_publish_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_publish |-> tuple_we || range_we || $past(
      publishing && ((|(acl_ack & acl_we)) || (|(host_ack & host_we)) || stash_wr_ack)
  ));
  a_publish_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      publishing && ((|(acl_ack & acl_we)) || (|(host_ack & host_we)) || stash_wr_ack) |=>
      cmd_publish);
  a_config_publishes :
  assert property (@(posedge clk) disable iff (!rst_n) tuple_we || range_we |-> cmd_publish);

  // The registered fence never shows open while the control unit's fence is closed during a
  // command
  a_fence_seen :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q && fence_seen |-> fence_open);
  a_done_ok_published :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_done && (cmd_status == ST_OK) |-> published_q || cmd_publish);
  a_done_refused_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_done && (cmd_status != ST_OK) |-> !published_q && !cmd_publish);

  // Publishing writes wait for the fence, and a row pair is written in one cycle
  a_acl_write_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
      publishing && |(acl_req & acl_we) |-> fence_open);
  a_host_write_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
      publishing && |(host_req & host_we) |-> fence_open);
  a_stash_write_fence :
  assert property (@(posedge clk) disable iff (!rst_n) publishing && stash_wr_req |-> fence_open);
  a_host_publishing :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(host_req & host_we) |-> publishing || moving);
  a_acl_moving :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(acl_req & acl_we) && !publishing |-> moving || !inserting);
  a_acl_write_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(acl_ack & acl_we) |-> (acl_ack & acl_we) == (acl_req & acl_we));
  a_one_table :
  assert property (@(posedge clk) disable iff (!rst_n) !(|acl_req && |host_req));

  // A move's requests name the buckets of the walk position, through the registered indices
  logic [SEARCH_WAYS-1:0][BUCKET_W-1:0] walk_bucket;

  for (genvar w = 0; w < SEARCH_WAYS; w++) begin : g_walk_bucket
    assign walk_bucket[w] = (walk_way == 1'(w)) ? walk_index : walk_source;
  end

  // Requests hold until granted
  for (genvar b = 0; b < ACL_BANKS; b++) begin : g_acl_bank
    a_move_address :
    assert property (@(posedge clk) disable iff (!rst_n)
        moving && acl_req[b] |-> acl_addr[b] == ACL_INDEX_W'(walk_bucket[b%SEARCH_WAYS]));
    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        acl_req[b] && !acl_ack[b] |=> acl_req[b] && $stable(
        acl_we[b]
    ) && $stable(
        acl_addr[b]
    ) && $stable(
        acl_wdata[b]
    ));
  end

  for (genvar w = 0; w < HOST_WAYS; w++) begin : g_host_way
    a_move_address :
    assert property (@(posedge clk) disable iff (!rst_n)
        moving && host_req[w] |-> host_addr[w] == HOST_INDEX_W'(walk_bucket[w]));
    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_req[w] && !host_ack[w] |=> host_req[w] && $stable(
        host_we[w]
    ) && $stable(
        host_addr[w]
    ) && $stable(
        host_wdata[w]
    ));
  end

  a_stash_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_wr_req && !stash_wr_ack |=> stash_wr_req && $stable(
      stash_wr_index
  ) && $stable(
      stash_wr_entry
  ));
  // A new entry takes a free place and a clear removes a live one
  a_stash_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_wr_req && stash_wr_entry.valid |-> !stash_entries[stash_wr_index].valid);
  a_stash_clear_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_wr_req && !stash_wr_entry.valid |-> stash_entries[stash_wr_index].valid);

  // Stash reads name a live entry while no stash write waits, and each read made outside reset
  // is answered in the next cycle. The refill rule is the selected entry's own when the row
  // builder takes it.
  a_stash_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n) stash_rd_valid == $past(
      stash_rd_req && rst_n
  ));
  a_stash_read_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_rd_req |-> stash_entries[stash_rd_index].valid);
  a_stash_read_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) stash_rd_req |-> !stash_wr_req);
  a_refill_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      refill_take |-> stash_entries[refill_select].valid &&
      (refill_rule == stash_entries[refill_select].rule));

  // Find the entry of the command's identity by comparing every entry in full
  logic                     hash_seen_q;
  logic                     identity_hit;
  logic [STASH_INDEX_W-1:0] identity_index;

  always_comb begin
    identity_hit   = 1'b0;
    identity_index = '0;
    for (int unsigned i = STASH_ENTRIES; i > 0; i--) begin
      if (stash_entries[i-1].valid && stash_entries[i-1].tuple == scan_tuple
          && stash_entries[i-1].rule.key == scan_rule.key
          && stash_entries[i-1].rule.range0 == scan_rule.range0
          && stash_entries[i-1].rule.range1 == scan_rule.range1) begin
        identity_hit   = 1'b1;
        identity_index = STASH_INDEX_W'(i - 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hash_seen_q <= 1'b0;
    end else if (scan_valid) begin
      hash_seen_q <= 1'b0;
    end else if (acl_hash_valid) begin
      hash_seen_q <= 1'b1;
    end
  end

  // The stash search answers after the hash, with the one entry of the same identity
  a_scan_after_hash :
  assert property (@(posedge clk) disable iff (!rst_n) scan_valid |-> hash_seen_q);
  a_scan_identity :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_valid |-> scan_hit == identity_hit && (!identity_hit || scan_hit_index == identity_index));
  a_stash_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stash_used) <= STASH_ENTRIES);

  // The stash count follows the valid entries two cycles late. The delayed counts here are
  // cleared with the entries, so a count from before a reset of one cycle still fails.
  logic [STASH_COUNT_W-1:0]                    valid_entries;
  logic [              1:0][STASH_COUNT_W-1:0] valid_entries_q;

  always_comb begin
    valid_entries = '0;
    for (int unsigned i = 0; i < STASH_ENTRIES; i++) begin
      valid_entries += STASH_COUNT_W'(stash_entries[i].valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_entries_q <= '0;
    end else begin
      valid_entries_q <= {valid_entries_q[0], valid_entries};
    end
  end

  a_stash_used_count :
  assert property (@(posedge clk) disable iff (!rst_n) stash_used == valid_entries_q[1]);

  // Keep the last known contents of every row that a command reads or writes
  logic       [ACL_BANKS-1:0]                   acl_known_q;
  logic       [ACL_BANKS-1:0][ ACL_INDEX_W-1:0] acl_known_addr_q;
  logic       [ACL_BANKS-1:0][ ACL_INDEX_W-1:0] acl_read_addr_q;
  acl_row_t   [ACL_BANKS-1:0]                   acl_known_row_q;
  logic       [ACL_BANKS-1:0]                   acl_moved_q;
  acl_slot_t  [ACL_BANKS-1:0]                   acl_moved_slot_q;
  logic       [HOST_WAYS-1:0]                   host_known_q;
  logic       [HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_known_addr_q;
  logic       [HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_read_addr_q;
  host_row_t  [HOST_WAYS-1:0]                   host_known_row_q;
  logic       [HOST_WAYS-1:0]                   host_moved_q;
  host_slot_t [HOST_WAYS-1:0]                   host_moved_slot_q;
  logic       [ACL_BANKS-1:0]                   acl_write_ack;
  logic       [HOST_WAYS-1:0]                   host_write_ack;

  assign acl_write_ack  = acl_ack & acl_we;
  assign host_write_ack = host_ack & host_we;

  always_ff @(posedge clk) begin
    if (!rst_n || (cmd_valid && cmd_ready)) begin
      acl_known_q  <= '0;
      acl_moved_q  <= '0;
      host_known_q <= '0;
      host_moved_q <= '0;
    end else begin
      for (int unsigned b = 0; b < ACL_BANKS; b++) begin
        if (acl_ack[b] && !acl_we[b]) begin
          acl_read_addr_q[b] <= acl_addr[b];
        end
        if (acl_rvalid[b]) begin
          acl_known_q[b] <= 1'b1;
          acl_known_addr_q[b] <= acl_read_addr_q[b];
          acl_known_row_q[b] <= acl_rdata[b];
        end
        if (acl_write_ack[b]) begin
          acl_known_q[b] <= 1'b1;
          acl_known_addr_q[b] <= acl_addr[b];
          acl_known_row_q[b] <= acl_wdata[b];
          for (int unsigned s = 0; s < ACL_SLOTS; s++) begin
            if (acl_wdata[b][s].valid && (acl_wdata[b][s] != acl_known_row_q[b][s])) begin
              acl_moved_q[b] <= 1'b1;
              acl_moved_slot_q[b] <= acl_wdata[b][s];
            end
          end
        end
      end
      for (int unsigned w = 0; w < HOST_WAYS; w++) begin
        if (host_ack[w] && !host_we[w]) begin
          host_read_addr_q[w] <= host_addr[w];
        end
        if (host_rvalid[w]) begin
          host_known_q[w] <= 1'b1;
          host_known_addr_q[w] <= host_read_addr_q[w];
          host_known_row_q[w] <= host_rdata[w];
        end
        if (host_write_ack[w]) begin
          host_known_q[w] <= 1'b1;
          host_known_addr_q[w] <= host_addr[w];
          host_known_row_q[w] <= host_wdata[w];
          for (int unsigned s = 0; s < HOST_SLOTS; s++) begin
            if (host_wdata[w][s].valid && (host_wdata[w][s] != host_known_row_q[w][s])) begin
              host_moved_q[w] <= 1'b1;
              host_moved_slot_q[w] <= host_wdata[w][s];
            end
          end
        end
      end
    end
  end

  // Judge every table write against the row it rewrites. During an insert, an entry may leave
  // a slot only if the previous write to the other way placed exactly that entry.
  logic [ACL_BANKS-1:0] acl_blind;
  logic [ACL_BANKS-1:0] acl_lost;
  logic [ACL_BANKS-1:0] acl_wide_change;
  logic [HOST_WAYS-1:0] host_blind;
  logic [HOST_WAYS-1:0] host_lost;
  logic [HOST_WAYS-1:0] host_wide_change;

  always_comb begin
    for (int unsigned b = 0; b < ACL_BANKS; b++) begin
      int unsigned changed;
      changed = 0;
      acl_blind[b] = acl_write_ack[b] && !(acl_known_q[b] && (acl_known_addr_q[b] == acl_addr[b]));
      acl_lost[b] = 1'b0;
      for (int unsigned s = 0; s < ACL_SLOTS; s++) begin
        if (acl_wdata[b][s] != acl_known_row_q[b][s]) begin
          changed++;
          if (inserting && acl_known_row_q[b][s].valid &&
              !(acl_moved_q[b^1] && (acl_moved_slot_q[b^1] == acl_known_row_q[b][s]))) begin
            acl_lost[b] = acl_write_ack[b];
          end
        end
      end
      acl_wide_change[b] = acl_write_ack[b] && (changed > 1);
    end
    for (int unsigned w = 0; w < HOST_WAYS; w++) begin
      int unsigned changed;
      changed = 0;
      host_blind[w] = host_write_ack[w] &&
          !(host_known_q[w] && (host_known_addr_q[w] == host_addr[w]));
      host_lost[w] = 1'b0;
      for (int unsigned s = 0; s < HOST_SLOTS; s++) begin
        if (host_wdata[w][s] != host_known_row_q[w][s]) begin
          changed++;
          if (inserting && host_known_row_q[w][s].valid &&
              !(host_moved_q[w^1] && (host_moved_slot_q[w^1] == host_known_row_q[w][s]))) begin
            host_lost[w] = host_write_ack[w];
          end
        end
      end
      host_wide_change[w] = host_write_ack[w] && (changed > 1);
    end
  end

  // A stash clear that publishes nothing is a refill, and the last write to some bank must
  // already have placed the entry's rule, an IPv4 slot or the low half of an IPv6 pair
  acl_rule_t stash_clear_rule;
  logic      stash_refill_clear;
  logic      stash_refill_copied;

  assign stash_clear_rule   = stash_entries[stash_wr_index].rule;
  assign stash_refill_clear = stash_wr_ack && !stash_wr_entry.valid && !publishing;

  always_comb begin
    stash_refill_copied = 1'b0;
    for (int unsigned b = 0; b < ACL_BANKS; b++) begin
      if (acl_moved_q[b] && ((acl_moved_slot_q[b].payload == pack_v4_rule(
              stash_clear_rule
          )) || (acl_moved_slot_q[b].payload == stash_clear_rule[ACL_PAYLOAD_W-1:0]))) begin
        stash_refill_copied = 1'b1;
      end
    end
  end

  a_acl_read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n) acl_blind == '0);
  a_acl_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) acl_wide_change == '0);
  a_host_read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n) host_blind == '0);

  // Copy before clear. A rule or host route that a move displaces was written to its other
  // bucket in an earlier update cycle, and a refilled rule was written to the table before
  // its stash entry is cleared. Table writes reach the tile one cycle after their grant and
  // the stash changes at the end of its grant cycle, so for every lookup the entry is in a
  // bucket or in the stash.
  a_acl_copy_before_clear :
  assert property (@(posedge clk) !rst_n || (acl_lost == '0));
  a_host_copy_before_clear :
  assert property (@(posedge clk) !rst_n || (host_lost == '0));
  a_stash_refill_copy_first :
  assert property (@(posedge clk) !rst_n || !stash_refill_clear || stash_refill_copied);
  a_host_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) host_wide_change == '0);

  // Every ACL row the engine reads, the search's included, agrees with its free bit
  for (genvar b = 0; b < ACL_BANKS; b++) begin : g_free_bit
    a_free_bit :
    assert property (@(posedge clk) disable iff (!rst_n)
        acl_rvalid[b] |-> acl_free[b][acl_read_addr_q[b][ACL_ROW_SELECT_W-1:0]] ==
        !(acl_rdata[b][0].valid && acl_rdata[b][1].valid));
  end

  // Count the bucket reads of the search and the moves of the command

  int unsigned search_reads_q;
  int unsigned moves_q;
  int unsigned step_reads;

  always_comb begin
    step_reads = 0;
    if (|(acl_ack & ~acl_we & WAY0_BANKS) || (host_ack[0] && !host_we[0])) begin
      step_reads++;
    end
    if (|(acl_ack & ~acl_we & ~WAY0_BANKS) || (host_ack[1] && !host_we[1])) begin
      step_reads++;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (cmd_valid && cmd_ready)) begin
      search_reads_q <= SEARCH_WAYS;
      moves_q <= 0;
    end else begin
      if (searching) begin
        search_reads_q <= search_reads_q + step_reads;
      end
      if (!publishing && inserting && ((|acl_write_ack) || (|host_write_ack))) begin
        moves_q <= moves_q + 1;
      end
    end
  end

  a_search_reads :
  assert property (@(posedge clk) disable iff (!rst_n) search_reads_q <= MAX_READS);
  a_search_reads_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      searching && search_finished |=> search_reads_q == 32'(search_reads));
  a_moves :
  assert property (@(posedge clk) disable iff (!rst_n) moves_q <= MAX_MOVES);
  a_moves_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_done |-> 32'(cmd_detail[DETAIL_MOVES_LSB+:DETAIL_MOVES_W]) == ((cmd_status == ST_OK) ?
      moves_q : 0));

endmodule

bind fhd_aupd fhd_aupd_chk u_aupd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_done(cmd_done),
    .cmd_status(cmd_status),
    .cmd_detail(cmd_detail),
    .inserting(op.insert),
    .cmd_publish(cmd_publish),
    .fence_open(fence_open),
    .fence_seen(u_seq.fence_q),
    .walk_way(path_way),
    .walk_index(u_path.path_index),
    .walk_source(u_path.source_index),
    .acl_req(acl_req),
    .acl_we(acl_we),
    .acl_addr(acl_addr),
    .acl_wdata(acl_wdata),
    .acl_ack(acl_ack),
    .acl_rvalid(acl_rvalid),
    .acl_rdata(acl_rdata),
    .host_req(host_req),
    .host_we(host_we),
    .host_addr(host_addr),
    .host_wdata(host_wdata),
    .host_ack(host_ack),
    .host_rvalid(host_rvalid),
    .host_rdata(host_rdata),
    .stash_wr_req(stash_wr_req),
    .stash_wr_ack(stash_wr_ack),
    .stash_wr_index(stash.wr_index),
    .stash_wr_entry(stash.wr_entry),
    .stash_entries(stash_entries),
    .stash_rd_req(stash.rd_req),
    .stash_rd_index(stash.rd_index),
    .stash_rd_valid(stash.rd_valid),
    .refill_take(state == S_REFILL_BUILD),
    .refill_select(refill_select),
    .refill_rule(stash_rule),
    .publishing(publishing),
    .searching(searching),
    .moving(moving),
    .search_finished(search_finished),
    .search_reads(search_reads),
    .tuple_we(tuple_we),
    .range_we(range_we),
    .stash_used(stash_used),
    .acl_hash_valid(acl_hash_valid),
    .scan_valid(scan_valid),
    .scan_hit(scan_hit),
    .scan_hit_index(scan_hit_index),
    .scan_tuple(cmd_q.tuple),
    .scan_rule(rule),
    .acl_free(acl_free)
);

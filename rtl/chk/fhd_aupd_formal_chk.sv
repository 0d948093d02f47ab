// ACL rule findability check

module fhd_aupd_formal_chk
  import fhd_pkg::*;
  import fhd_aupd_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              cmd_valid,
    input logic                                              cmd_ready,
    // Only the ACL fields of the command are followed
    /* verilator lint_off UNUSEDSIGNAL */
    input cmd_t                                              cmd_in,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                              cmd_done,
    input status_e                                           cmd_status,
    input tuple_cfg_t   [   ACL_TUPLES-1:0]                  tuples,
    input logic         [    ACL_BANKS-1:0]                  acl_ack,
    input logic         [    ACL_BANKS-1:0]                  acl_we,
    input logic         [    ACL_BANKS-1:0][ACL_INDEX_W-1:0] acl_addr,
    input acl_row_t     [    ACL_BANKS-1:0]                  acl_wdata,
    input stash_entry_t [STASH_ENTRIES-1:0]                  stash_entries,
    input aupd_state_e                                       state,
    input logic         [    ACL_BANKS-1:0]                  acl_req,
    input logic         [    ACL_BANKS-1:0]                  acl_rvalid,
    input logic         [    HOST_WAYS-1:0]                  host_req,
    input logic         [    HOST_WAYS-1:0]                  host_rvalid,
    input logic         [    ACL_BANKS-1:0]                  acl_read_pending,
    input logic         [    ACL_BANKS-1:0]                  acl_write_pending,
    input logic         [    HOST_WAYS-1:0]                  host_read_pending,
    input logic         [    HOST_WAYS-1:0]                  host_write_pending,
    input logic                                              publishing,
    input logic                                              refill,
    input logic                                              acl_hash_start,
    input logic                                              host_hash_start,
    input logic                                              acl_hash_valid,
    input logic                                              host_hash_valid,
    input logic                                              scan_valid,
    input logic                                              job_valid,
    input logic                                              stash_wr_req,
    input logic                                              stash_rd_req,
    input logic                                              stash_wr_ack,
    input stash_entry_t                                      stash_wr_entry
);

  localparam int unsigned SCALED_W = HASH_W + 3;

  typedef logic [HASH_W-1:0][ACL_KEY_W-1:0] matrix_t;

  localparam matrix_t WAY_MATRIX[ACL_WAYS] = '{fhd_h3_pkg::H3_ACL_WAY0, fhd_h3_pkg::H3_ACL_WAY1};

  // Compute a row from the published H3 matrices
  function automatic logic [ACL_INDEX_W-1:0] bucket_of(input acl_key_t key, input logic way);
    logic [  HASH_W-1:0] hash;
    logic [SCALED_W-1:0] scaled;
    for (int unsigned j = 0; j < HASH_W; j++) begin
      hash[j] = ^(key & WAY_MATRIX[way][j]);
    end
    scaled = SCALED_W'(hash) * SCALED_W'(BUCKET_MULTIPLIER);
    return ACL_INDEX_W'(scaled >> ACL_BUCKET_SHIFT);
  endfunction

  // Mask a command's rule as the tuple stores it
  acl_rule_t cmd_rule;
  logic      cmd_v4_rule;
  logic      accepted;

  always_comb begin
    cmd_rule = cmd_in.rule;
    cmd_rule.key.src[ADDR_W-1:V4_ADDR_W] = '0;
    cmd_rule.key.dst[ADDR_W-1:V4_ADDR_W] = '0;
    cmd_rule.key = cmd_rule.key & tuples[cmd_in.tuple].mask;
  end

  assign cmd_v4_rule = (32'(cmd_in.tuple) < ACL_TUPLES) && tuples[cmd_in.tuple].valid &&
      (tuples[cmd_in.tuple].family == FAMILY_V4) && (cmd_in.family == FAMILY_V4);
  assign accepted = cmd_valid && cmd_ready;

  // Follow one IPv4 rule at a time, from its insert until a delete of it is accepted
  logic                                      armed_q;
  logic                                      inserting_q;
  logic                                      following_q;
  acl_rule_t                                 rule_q;
  logic      [ TUPLE_W-1:0]                  tuple_q;
  logic      [ACL_WAYS-1:0][ACL_INDEX_W-1:0] bucket_q;
  logic      [ACL_WAYS-1:0]                  known_q;
  acl_row_t  [ACL_WAYS-1:0]                  row_q;
  logic                                      same_rule;
  logic                                      release_rule;

  assign same_rule = (cmd_in.tuple == tuple_q) && (cmd_rule.key == rule_q.key) &&
      (cmd_rule.range0 == rule_q.range0) && (cmd_rule.range1 == rule_q.range1);
  assign release_rule = following_q && accepted && (cmd_in.opcode == OP_ACL_DELETE) && same_rule;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      inserting_q <= 1'b0;
      following_q <= 1'b0;
      known_q <= '0;
    end else begin
      // Pick the next insert while no rule is followed
      if (!armed_q && accepted && (cmd_in.opcode == OP_ACL_INSERT) && cmd_v4_rule) begin
        armed_q <= 1'b1;
        inserting_q <= 1'b1;
        rule_q <= cmd_rule;
        tuple_q <= cmd_in.tuple;
        bucket_q[0] <= bucket_of(cmd_rule.key, 1'b0);
        bucket_q[1] <= bucket_of(cmd_rule.key, 1'b1);
        known_q <= '0;
      end

      // Follow the rule once its insert completes, or drop it on a refusal
      if (inserting_q && cmd_done) begin
        inserting_q <= 1'b0;
        following_q <= (cmd_status == ST_OK);
        armed_q <= (cmd_status == ST_OK);
      end

      if (release_rule) begin
        armed_q <= 1'b0;
        following_q <= 1'b0;
      end

      // Keep both bucket rows from their writes
      for (int unsigned w = 0; w < ACL_WAYS; w++) begin
        for (int unsigned b = 0; b < ACL_BANKS; b++) begin
          if (armed_q && (b == 2 * 32'(tuple_q) + w) && acl_ack[b] && acl_we[b] &&
              (acl_addr[b] == bucket_q[w])) begin
            known_q[w] <= 1'b1;
            row_q[w]   <= acl_wdata[b];
          end
        end
      end
    end
  end

  // Look for the rule in its buckets and in the stash, as a lookup between two update cycles
  // sees them
  logic [ACL_WAYS-1:0] in_way;
  logic                in_stash;

  always_comb begin
    for (int unsigned w = 0; w < ACL_WAYS; w++) begin
      in_way[w] = 1'b0;
      for (int unsigned s = 0; s < ACL_SLOTS; s++) begin
        if (known_q[w] && row_q[w][s].valid && (row_q[w][s].payload == pack_v4_rule(rule_q))) begin
          in_way[w] = 1'b1;
        end
      end
    end
    in_stash = 1'b0;
    for (int unsigned e = 0; e < STASH_ENTRIES; e++) begin
      if (stash_entries[e].valid && (stash_entries[e].tuple == tuple_q) &&
          (stash_entries[e].rule == rule_q)) begin
        in_stash = 1'b1;
      end
    end
  end

  // A rule stays findable through every move, spill and refill
  a_rule_findable :
  assert property (@(posedge clk) disable iff (!rst_n) following_q |-> (in_way != '0) || in_stash);

  // Hold nothing of the last command while idle: no request, no read answer, no hash or stash
  // search result and no pending write
  logic quiet;

  assign quiet = (acl_req == '0) && (acl_rvalid == '0) && (host_req == '0)
      && (host_rvalid == '0) && (acl_read_pending == '0) && (acl_write_pending == '0)
      && (host_read_pending == '0) && (host_write_pending == '0) && !publishing && !refill
      && !acl_hash_start && !host_hash_start && !acl_hash_valid && !host_hash_valid
      && !scan_valid && !job_valid && !stash_wr_req && !stash_rd_req;

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (state == S_IDLE) |-> quiet);

  // Write every IPv4 rule into its own bucket, and every stash entry with its own buckets and
  // its tuple's mask. A tuple claimed by an IPv6 partner holds high halves and is left out.
  logic [ACL_BANKS-1:0] slot_misplaced;
  logic                 entry_misplaced;

  always_comb begin
    for (int unsigned b = 0; b < ACL_BANKS; b++) begin
      int unsigned tuple;
      logic        narrow;
      tuple  = b / ACL_WAYS;
      narrow = tuples[tuple].valid && (tuples[tuple].family == FAMILY_V4);
      if ((tuple % 2 == 1) && tuples[tuple-1].valid && (tuples[tuple-1].family == FAMILY_V6)) begin
        narrow = 1'b0;
      end
      slot_misplaced[b] = 1'b0;
      for (int unsigned s = 0; s < ACL_SLOTS; s++) begin
        acl_key_t stored_key;
        stored_key = unpack_v4_rule(acl_wdata[b][s].payload).key;
        if (acl_ack[b] && acl_we[b] && narrow && acl_wdata[b][s].valid && (bucket_of(
                stored_key, 1'(b % ACL_WAYS)
            ) != acl_addr[b])) begin
          slot_misplaced[b] = 1'b1;
        end
      end
    end
    entry_misplaced = stash_wr_ack && stash_wr_entry.valid
        && ((stash_wr_entry.mask != tuples[stash_wr_entry.tuple].mask)
        || (stash_wr_entry.bucket[0] != bucket_of(stash_wr_entry.rule.key, 1'b0)) ||
        (stash_wr_entry.bucket[1] != bucket_of(stash_wr_entry.rule.key, 1'b1)));
  end

  a_slot_placed :
  assert property (@(posedge clk) disable iff (!rst_n) slot_misplaced == '0);
  a_stash_entry_placed :
  assert property (@(posedge clk) disable iff (!rst_n) !entry_misplaced);

endmodule

bind fhd_aupd fhd_aupd_formal_chk u_aupd_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_in(cmd_in),
    .cmd_done(cmd_done),
    .cmd_status(cmd_status),
    .tuples(cfg.tuples),
    .acl_ack(acl_ack),
    .acl_we(acl_we),
    .acl_addr(acl_addr),
    .acl_wdata(acl_wdata),
    .stash_entries(stash_entries),
    .state(state),
    .acl_req(acl_req),
    .acl_rvalid(acl_rvalid),
    .host_req(host_req),
    .host_rvalid(host_rvalid),
    .acl_read_pending(acl_read_pending),
    .acl_write_pending(acl_write_pending),
    .host_read_pending(host_read_pending),
    .host_write_pending(host_write_pending),
    .publishing(publishing),
    .refill(refill),
    .acl_hash_start(acl_hash_start),
    .host_hash_start(host_hash_start),
    .acl_hash_valid(acl_hash_valid),
    .host_hash_valid(host_hash_valid),
    .scan_valid(scan_valid),
    .job_valid(job_valid),
    .stash_wr_req(stash_wr_req),
    .stash_rd_req(stash.rd_req),
    .stash_wr_ack(stash_wr_ack),
    .stash_wr_entry(stash_wr_entry)
);

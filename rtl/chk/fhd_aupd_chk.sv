// ACL update engine checks

module fhd_aupd_chk
  import fhd_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               cmd_valid,
    input logic                                               cmd_ready,
    input logic                                               cmd_done,
    input status_e                                            cmd_status,
    input logic                                               cmd_publish,
    input logic                                               fence_open,
    input logic         [    ACL_BANKS-1:0]                   acl_req,
    input logic         [    ACL_BANKS-1:0]                   acl_we,
    input logic         [    ACL_BANKS-1:0][ ACL_INDEX_W-1:0] acl_addr,
    input acl_row_t     [    ACL_BANKS-1:0]                   acl_wdata,
    input logic         [    ACL_BANKS-1:0]                   acl_ack,
    input logic         [    HOST_WAYS-1:0]                   host_req,
    input logic         [    HOST_WAYS-1:0]                   host_we,
    input logic         [    HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_addr,
    input host_row_t    [    HOST_WAYS-1:0]                   host_wdata,
    input logic         [    HOST_WAYS-1:0]                   host_ack,
    input logic                                               stash_wr_req,
    input logic                                               stash_wr_ack,
    input logic         [STASH_INDEX_W-1:0]                   stash_wr_index,
    input stash_entry_t                                       stash_wr_entry,
    input stash_entry_t [STASH_ENTRIES-1:0]                   stash_entries,
    input logic                                               publishing,
    input logic                                               tuple_we,
    input logic                                               range_we,
    input logic         [STASH_COUNT_W-1:0]                   stash_used,
    input logic                                               acl_hash_valid,
    input logic                                               scan_valid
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
  assert property (@(posedge clk) disable iff (!rst_n) cmd_publish |-> busy_q && !cmd_done);
  a_publish_once :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_publish |-> !published_q);
  a_publish_fence :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_publish |-> fence_open);
  a_publish_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_publish |-> (|(acl_ack & acl_we)) || (|(host_ack & host_we)) || stash_wr_ack || tuple_we ||
      range_we);
  a_done_ok_published :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_done && (cmd_status == ST_OK) |-> published_q);
  a_done_refused_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_done && (cmd_status != ST_OK) |-> !published_q);

  // Publishing writes wait for the fence, and a row pair is written in one cycle
  a_acl_write_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
      publishing && |(acl_req & acl_we) |-> fence_open);
  a_host_write_fence :
  assert property (@(posedge clk) disable iff (!rst_n) |(host_req & host_we) |-> fence_open);
  a_stash_write_fence :
  assert property (@(posedge clk) disable iff (!rst_n) publishing && stash_wr_req |-> fence_open);
  a_host_publishing :
  assert property (@(posedge clk) disable iff (!rst_n) |(host_req & host_we) |-> publishing);
  a_acl_write_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(acl_ack & acl_we) |-> (acl_ack & acl_we) == (acl_req & acl_we));
  a_one_table :
  assert property (@(posedge clk) disable iff (!rst_n) !(|acl_req && |host_req));

  // Requests hold until granted
  for (genvar b = 0; b < ACL_BANKS; b++) begin : g_acl_bank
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

  // Stash search keeps step with the hash
  a_scan_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) acl_hash_valid == scan_valid);
  a_stash_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stash_used) <= STASH_ENTRIES);

endmodule

bind fhd_aupd fhd_aupd_chk u_aupd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_done(cmd_done),
    .cmd_status(cmd_status),
    .cmd_publish(cmd_publish),
    .fence_open(fence_open),
    .acl_req(acl_req),
    .acl_we(acl_we),
    .acl_addr(acl_addr),
    .acl_wdata(acl_wdata),
    .acl_ack(acl_ack),
    .host_req(host_req),
    .host_we(host_we),
    .host_addr(host_addr),
    .host_wdata(host_wdata),
    .host_ack(host_ack),
    .stash_wr_req(stash_wr_req),
    .stash_wr_ack(stash_wr_ack),
    .stash_wr_index(stash.wr_index),
    .stash_wr_entry(stash.wr_entry),
    .stash_entries(stash_entries),
    .publishing(publishing_q),
    .tuple_we(tuple_we),
    .range_we(range_we),
    .stash_used(stash_used),
    .acl_hash_valid(acl_hash_valid),
    .scan_valid(scan_valid)
);

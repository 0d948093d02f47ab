// Cuckoo path search checks

module fhd_aupd_search_chk
  import fhd_pkg::*;
  import fhd_aupd_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             active,
    input logic                                             found,
    input logic                                             start,
    input logic         [SEARCH_WAYS-1:0]                   read_req,
    input logic         [SEARCH_WAYS-1:0][    BUCKET_W-1:0] read_index,
    input logic         [SEARCH_WAYS-1:0]                   read_ack,
    input logic         [SEARCH_WAYS-1:0]                   arrived,
    input logic         [SEARCH_WAYS-1:0][SEARCH_SLOTS-1:0] job_pending,
    input logic                                             flight_last,
    input logic                                             child_valid,
    input logic         [SEARCH_WAYS-1:0][NODE_COUNT_W-1:0] count,
    input logic         [SEARCH_WAYS-1:0][NODE_COUNT_W-1:0] head,
    input search_node_t [SEARCH_WAYS-1:0][   WAY_NODES-1:0] node,
    input logic         [    READS_W-1:0]                   reads,
    input logic         [    MOVES_W-1:0]                   moves,
    input logic                                             path_next,
    input logic                                             path_root
);

  // Hash results line up with the jobs that asked for them
  a_child_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> (flight_last == child_valid));

  // A row arrives only after the previous row's jobs have left
  a_arrival_clear :
  assert property (@(posedge clk) disable iff (!rst_n) active && (|arrived) |-> job_pending == '0);

  // Read budget and list bounds
  a_read_budget :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reads) <= MAX_READS);
  for (genvar w = 0; w < SEARCH_WAYS; w++) begin : g_way
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(count[w]) <= WAY_NODES);
    a_head_bound :
    assert property (@(posedge clk) disable iff (!rst_n) head[w] <= count[w]);
    a_read_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_req[w] && !read_ack[w] && !start |=> read_req[w] && $stable(
        read_index[w]
    ));
    // The registered read index names the bucket at the head of the list
    a_read_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_req[w] |-> read_index[w] == node[w][head[w][SEARCH_NODE_W-1:0]].bucket);
  end

  // Path length and walk
  a_moves_bound :
  assert property (@(posedge clk) disable iff (!rst_n) found |-> 32'(moves) <= MAX_MOVES);
  a_leaf_below_root :
  assert property (@(posedge clk) disable iff (!rst_n) found |-> moves != '0);
  a_walk_stops_at_root :
  assert property (@(posedge clk) disable iff (!rst_n) path_next |-> !path_root);

endmodule

bind fhd_aupd_search fhd_aupd_search_chk u_search_chk (
    .clk(clk),
    .rst_n(rst_n),
    .active(active_q),
    .found(found_q),
    .start(start),
    .read_req(read_req),
    .read_index(read_index),
    .read_ack(read_ack),
    .arrived(arrived_q),
    .job_pending(job_pending_q),
    .flight_last(flight_valid_q[HASH_LATENCY-1]),
    .child_valid(child_valid),
    .count(count_q),
    .head(head_q),
    .node(node_q),
    .reads(reads_q),
    .moves(moves),
    .path_next(path_next),
    .path_root(path_root)
);

// Cuckoo path search and walk

module fhd_aupd_search
  import fhd_pkg::*;
  import fhd_aupd_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     start,
    input  logic [SEARCH_WAYS-1:0][    BUCKET_W-1:0] root,
    output logic [SEARCH_WAYS-1:0]                   read_req,
    output logic [SEARCH_WAYS-1:0][    BUCKET_W-1:0] read_index,
    input  logic [SEARCH_WAYS-1:0]                   read_ack,
    input  logic [SEARCH_WAYS-1:0]                   read_rvalid,
    input  logic [SEARCH_WAYS-1:0][SEARCH_SLOTS-1:0] row_used,
    output logic                                     job_valid,
    output logic                                     job_way,
    output logic                                     job_slot,
    input  logic                                     child_valid,
    input  logic [SEARCH_WAYS-1:0][    BUCKET_W-1:0] child_bucket,
    input  logic [SEARCH_WAYS-1:0]                   child_free,
    output logic                                     finished,
    output logic                                     found,
    output logic [    MOVES_W-1:0]                   moves,
    output logic [    READS_W-1:0]                   reads,
    input  logic                                     path_next,
    output logic                                     path_way,
    output logic [   BUCKET_W-1:0]                   path_index,
    output logic                                     path_slot,
    output logic                                     path_root,
    output logic                                     path_leaf,
    output logic [   BUCKET_W-1:0]                   source_index,
    output logic                                     source_slot
);

  // Visited buckets, one list per way in breadth-first order
  search_node_t [  SEARCH_WAYS-1:0][    WAY_NODES-1:0] node_q;
  logic         [  SEARCH_WAYS-1:0][    WAY_NODES-1:0] node_valid_q;
  logic         [  SEARCH_WAYS-1:0][ NODE_COUNT_W-1:0] count_q;
  logic         [  SEARCH_WAYS-1:0][ NODE_COUNT_W-1:0] head_q;

  // Reads, arrivals and hash jobs in flight
  logic                                                active_q;
  logic                                                found_q;
  logic         [  SEARCH_WAYS-1:0]                    requested_q;
  logic         [  SEARCH_WAYS-1:0]                    outstanding_q;
  logic         [  SEARCH_WAYS-1:0]                    arrived_q;
  logic         [  SEARCH_WAYS-1:0][SEARCH_NODE_W-1:0] row_node_q;
  search_node_t [  SEARCH_WAYS-1:0]                    row_record_q;
  logic         [  SEARCH_WAYS-1:0][ SEARCH_SLOTS-1:0] job_pending_q;
  logic         [  SEARCH_WAYS-1:0][SEARCH_NODE_W-1:0] job_node_q;
  logic         [  SEARCH_WAYS-1:0][      MOVES_W-1:0] job_depth_q;
  logic         [ HASH_LATENCY-1:0]                    flight_valid_q;
  logic         [ HASH_LATENCY-1:0]                    flight_way_q;
  logic         [ HASH_LATENCY-1:0]                    flight_slot_q;
  logic         [ HASH_LATENCY-1:0][SEARCH_NODE_W-1:0] flight_node_q;
  logic         [ HASH_LATENCY-1:0][      MOVES_W-1:0] flight_depth_q;
  logic         [      READS_W-1:0]                    reads_q;

  // Leaf and walk position
  search_node_t                                        leaf_q;
  logic                                                path_leaf_q;
  logic                                                path_way_q;
  logic         [SEARCH_NODE_W-1:0]                    path_node_q;
  logic                                                path_slot_q;

  // Pick the next hash job, slot 0 of both rows first
  logic                                                job_pick_way;
  logic                                                job_pick_slot;

  always_comb begin
    job_pick_way  = 1'b0;
    job_pick_slot = 1'b0;
    if (job_pending_q[0][0]) begin
      job_pick_way  = 1'b0;
      job_pick_slot = 1'b0;
    end else if (job_pending_q[1][0]) begin
      job_pick_way  = 1'b1;
      job_pick_slot = 1'b0;
    end else if (job_pending_q[0][1]) begin
      job_pick_way  = 1'b0;
      job_pick_slot = 1'b1;
    end else begin
      job_pick_way  = 1'b1;
      job_pick_slot = 1'b1;
    end
  end

  assign job_valid = active_q && !found_q && (job_pending_q != '0);
  assign job_way   = job_pick_way;
  assign job_slot  = job_pick_slot;

  // Find a free slot in an arriving row, way 0 first
  logic [SEARCH_WAYS-1:0] row_free;
  logic                   row_leaf;
  logic                   row_leaf_way;
  logic                   leaf_hit;

  always_comb begin
    for (int unsigned w = 0; w < SEARCH_WAYS; w++) begin
      row_free[w] = arrived_q[w] && !(&row_used[w]);
    end
    row_leaf = active_q && !found_q && (|row_free);
    row_leaf_way = !row_free[0];
  end

  // Check a hashed child against the buckets already listed for its way
  logic                child_way;
  logic [BUCKET_W-1:0] child_index;
  logic [ MOVES_W-1:0] parent_depth;
  logic                child_seen;
  logic                child_live;
  logic                child_leaf;
  logic                child_append;

  assign child_way = !flight_way_q[HASH_LATENCY-1];
  assign child_index = child_bucket[child_way];
  assign parent_depth = flight_depth_q[HASH_LATENCY-1];

  always_comb begin
    child_seen = 1'b0;
    for (int unsigned n = 0; n < WAY_NODES; n++) begin
      if (node_valid_q[child_way][n] && (node_q[child_way][n].bucket == child_index)) begin
        child_seen = 1'b1;
      end
    end
  end

  // A child known to be free ends the search without a read and needs no room in the list
  assign child_live = active_q && !found_q && flight_valid_q[HASH_LATENCY-1] && child_valid &&
      !child_seen && (parent_depth < MOVES_W'(MAX_MOVES));
  assign child_leaf = child_live && child_free[child_way] && !row_leaf;
  assign child_append = child_live && !child_free[child_way] &&
      (count_q[child_way] < NODE_COUNT_W'(WAY_NODES));

  assign leaf_hit = row_leaf || child_leaf;

  // Read one listed node of each way: the next bucket to request while the search runs, and the
  // walk position once it has finished. The read index is registered, because it crosses the
  // sequencer part to the table ports. A request rises at least one cycle after its head entry
  // was listed and named by the head pointer, so the register holds that entry's bucket.
  logic         [SEARCH_WAYS-1:0]                    queued;
  logic         [SEARCH_WAYS-1:0][SEARCH_NODE_W-1:0] port_index;
  search_node_t [SEARCH_WAYS-1:0]                    port_node;
  logic         [SEARCH_WAYS-1:0][     BUCKET_W-1:0] read_index_q;

  for (genvar w = 0; w < SEARCH_WAYS; w++) begin : g_read
    assign queued[w] = (head_q[w] < count_q[w]);
    assign port_index[w] = active_q ? head_q[w][SEARCH_NODE_W-1:0] : path_node_q;
    assign port_node[w] = node_q[w][port_index[w]];
    assign read_req[w] = requested_q[w];
    assign read_index[w] = read_index_q[w];

    always_ff @(posedge clk) begin
      read_index_q[w] <= port_node[w].bucket;
    end
  end

  // Sequence the search
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      found_q <= 1'b0;
      node_valid_q <= '0;
      count_q <= '0;
      head_q <= '0;
      requested_q <= '0;
      outstanding_q <= '0;
      arrived_q <= '0;
      job_pending_q <= '0;
      flight_valid_q <= '0;
      reads_q <= '0;
    end else if (start) begin
      // Both roots were read by the caller and arrive in the next cycle
      active_q <= 1'b1;
      found_q <= 1'b0;
      node_valid_q <= '0;
      for (int unsigned w = 0; w < SEARCH_WAYS; w++) begin
        node_valid_q[w][0] <= 1'b1;
        count_q[w] <= NODE_COUNT_W'(1);
        head_q[w] <= NODE_COUNT_W'(1);
      end
      requested_q <= '0;
      outstanding_q <= '0;
      arrived_q <= '1;
      job_pending_q <= '0;
      flight_valid_q <= '0;
      reads_q <= READS_W'(SEARCH_WAYS);
    end else begin
      // Track each way's read
      for (int unsigned w = 0; w < SEARCH_WAYS; w++) begin
        if (read_ack[w] && requested_q[w]) begin
          requested_q[w] <= 1'b0;
          outstanding_q[w] <= 1'b1;
          head_q[w] <= head_q[w] + 1'b1;
        end else if (active_q && !found_q && !requested_q[w] && !outstanding_q[w] && queued[w])
        begin
          requested_q[w] <= 1'b1;
        end
        if (read_rvalid[w] && outstanding_q[w]) begin
          outstanding_q[w] <= 1'b0;
        end
        arrived_q[w] <= read_rvalid[w] && outstanding_q[w];
      end
      reads_q <= reads_q + READS_W'(unsigned'($countones(read_ack & requested_q)));

      // Queue both slots of a full row for hashing
      if (job_valid) begin
        job_pending_q[job_pick_way][job_pick_slot] <= 1'b0;
      end
      for (int unsigned w = 0; w < SEARCH_WAYS; w++) begin
        if (active_q && !found_q && !leaf_hit && arrived_q[w]) begin
          job_pending_q[w] <= '1;
          job_node_q[w] <= row_node_q[w];
          job_depth_q[w] <= row_record_q[w].depth;
        end
      end

      // Carry the jobs through the hash
      flight_valid_q <= {flight_valid_q[HASH_LATENCY-2:0], job_valid};

      // List each new child at the end of its way
      if (child_append) begin
        node_valid_q[child_way][count_q[child_way][SEARCH_NODE_W-1:0]] <= 1'b1;
        count_q[child_way] <= count_q[child_way] + 1'b1;
      end

      // Stop at the first row with a free slot
      if (leaf_hit) begin
        found_q <= 1'b1;
        job_pending_q <= '0;
      end

      if (finished) begin
        active_q <= 1'b0;
      end
    end
  end

  // Remember the node behind each read and each job
  always_ff @(posedge clk) begin
    if (start) begin
      row_node_q <= '0;
      for (int unsigned w = 0; w < SEARCH_WAYS; w++) begin
        node_q[w][0] <= '{bucket: root[w], parent: '0, parent_slot: 1'b0, depth: '0};
        row_record_q[w] <= '{bucket: root[w], parent: '0, parent_slot: 1'b0, depth: '0};
      end
    end else begin
      for (int unsigned w = 0; w < SEARCH_WAYS; w++) begin
        if (read_ack[w] && requested_q[w]) begin
          row_node_q[w]   <= head_q[w][SEARCH_NODE_W-1:0];
          row_record_q[w] <= port_node[w];
        end
      end
      if (child_append) begin
        node_q[child_way][count_q[child_way][SEARCH_NODE_W-1:0]] <= '{
            bucket: child_index,
            parent: flight_node_q[HASH_LATENCY-1],
            parent_slot: flight_slot_q[HASH_LATENCY-1],
            depth: parent_depth + 1'b1
        };
      end
    end
    flight_way_q   <= {flight_way_q[HASH_LATENCY-2:0], job_pick_way};
    flight_slot_q  <= {flight_slot_q[HASH_LATENCY-2:0], job_pick_slot};
    flight_node_q  <= {flight_node_q[HASH_LATENCY-2:0], job_node_q[job_pick_way]};
    flight_depth_q <= {flight_depth_q[HASH_LATENCY-2:0], job_depth_q[job_pick_way]};
  end

  // Select the node at the walk position, the leaf first
  search_node_t path_node;

  assign path_node = path_leaf_q ? leaf_q : port_node[path_way_q];

  // Walk from the leaf back to the root. The leaf's free slot is picked when its row is read.
  always_ff @(posedge clk) begin
    if (row_leaf) begin
      leaf_q <= row_record_q[row_leaf_way];
      path_way_q <= row_leaf_way;
    end else if (child_leaf) begin
      leaf_q <= '{
          bucket: child_index,
          parent: flight_node_q[HASH_LATENCY-1],
          parent_slot: flight_slot_q[HASH_LATENCY-1],
          depth: parent_depth + 1'b1
      };
      path_way_q <= child_way;
    end else if (path_next) begin
      path_way_q  <= !path_way_q;
      path_node_q <= path_node.parent;
      path_slot_q <= path_node.parent_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      path_leaf_q <= 1'b0;
    end else if (leaf_hit) begin
      path_leaf_q <= 1'b1;
    end else if (path_next || start) begin
      path_leaf_q <= 1'b0;
    end
  end

  assign path_way = path_way_q;
  assign path_index = path_node.bucket;
  assign path_slot = path_slot_q;
  assign path_root = (path_node.depth == '0);
  assign path_leaf = path_leaf_q;
  assign source_index = node_q[!path_way_q][path_node.parent].bucket;
  assign source_slot = path_node.parent_slot;

  // Report once every read has returned and no child is still on its way
  assign finished = active_q && (requested_q == '0) && (outstanding_q == '0) &&
      (arrived_q == '0) && (found_q || ((job_pending_q == '0) && (flight_valid_q == '0) &&
      (queued == '0)));
  assign found = found_q;
  assign moves = leaf_q.depth;
  assign reads = reads_q;

endmodule

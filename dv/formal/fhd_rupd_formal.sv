// Route update publication fence proof harness

module fhd_rupd_formal
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input logic                                   clk,
    input logic                                   cmd_valid,
    input cmd_t                                   cmd_word,
    input logic                                   fence,
    input logic [       BANKS-1:0]                bank_ack,
    input logic [ROOT_W-1:0]                      root_rdata,
    input logic [      LEVELS-1:0][NODE_PORT_W-1:0] node_rdata,
    input logic [    RESULT_W-1:0]                result_rdata,
    input logic                                   alloc_ack,
    input logic                                   alloc_granted,
    input logic                                   alloc_from_reserve,
    input logic [BLOCK_ADDR_W-1:0]                alloc_grant_base,
    input logic                                   alloc_defer_room,
    input logic                                   alloc_start_room,
    input logic [       POOLS-1:0]                mem_req,
    input logic [       POOLS-1:0]                mem_we,
    input logic [       POOLS-1:0][BLOCK_ADDR_W-1:0] mem_addr,
    input logic [       POOLS-1:0][ALLOC_WORD_W-1:0] mem_wdata
);

  fhd_cmd_if route_cmd ();
  fhd_alloc_if alloc ();
  fhd_bank_if #(
      .ADDR_W(ROOT_INDEX_W),
      .DATA_W(ROOT_W)
  ) root_port ();
  fhd_bank_if #(
      .ADDR_W(NODE_ADDR_W),
      .DATA_W(NODE_PORT_W)
  ) node_port[LEVELS] ();
  fhd_bank_if #(
      .ADDR_W(RESULT_ADDR_W),
      .DATA_W(RESULT_W)
  ) result_port ();

  logic             past_valid = 1'b0;
  logic             rst_n;
  logic [BANKS-1:0] bank_req;
  logic [BANKS-1:0] bank_we;
  logic [BANKS-1:0] read_ack;
  logic             write_ack;

  fhd_rupd u_rupd (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(route_cmd),
      .root_port(root_port),
      .node_port(node_port),
      .result_port(result_port),
      .alloc(alloc)
  );

  // Start in reset
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  assign rst_n = past_valid;

  // Offer commands that hold until taken
  assign route_cmd.valid      = cmd_valid;
  assign route_cmd.cmd        = cmd_word;
  assign route_cmd.fence_open = fence;

  always_ff @(posedge clk) begin
    if (past_valid && $past(rst_n && cmd_valid && !route_cmd.ready)) begin
      assume (cmd_valid && cmd_word == $past(cmd_word));
    end
  end

  // Keep the fence open, once it opens, until the next publishing write
  always_ff @(posedge clk) begin
    if (past_valid && $past(rst_n && fence && !route_cmd.publish)) begin
      assume (fence);
    end
  end

  // Grant bank requests at any time and return read data at each bank's latency
  assign bank_req[BANK_ROOT]   = root_port.req;
  assign bank_we[BANK_ROOT]    = root_port.we;
  assign bank_req[POOL_RESULT] = result_port.req;
  assign bank_we[POOL_RESULT]  = result_port.we;

  for (genvar level = 0; level < LEVELS; level++) begin : g_node
    logic [LAT_NODE-1:0] reads;

    assign bank_req[level]       = node_port[level].req;
    assign bank_we[level]        = node_port[level].we;
    assign node_port[level].ack  = bank_ack[level];
    assign node_port[level].rdata = node_rdata[level];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        reads <= '0;
      end else begin
        reads <= {reads[LAT_NODE-2:0], read_ack[level]};
      end
    end

    assign node_port[level].rvalid = reads[LAT_NODE-1];
  end

  logic [LAT_ROOT-1:0] root_reads;
  logic [LAT_RESULT-1:0] result_reads;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_reads   <= '0;
      result_reads <= '0;
    end else begin
      root_reads   <= {root_reads[LAT_ROOT-2:0], read_ack[BANK_ROOT]};
      result_reads <= {result_reads[LAT_RESULT-2:0], read_ack[POOL_RESULT]};
    end
  end

  assign root_port.ack      = bank_ack[BANK_ROOT];
  assign root_port.rdata    = root_rdata;
  assign root_port.rvalid   = root_reads[LAT_ROOT-1];
  assign result_port.ack    = bank_ack[POOL_RESULT];
  assign result_port.rdata  = result_rdata;
  assign result_port.rvalid = result_reads[LAT_RESULT-1];

  always_comb begin
    assume ((bank_ack & ~bank_req) == '0);
  end

  assign read_ack  = bank_ack & bank_req & ~bank_we;
  assign write_ack = |(bank_ack & bank_req & bank_we);

  // Answer block requests with any outcome, and raise link-word requests that hold until
  // granted
  assign alloc.ack          = alloc_ack;
  assign alloc.granted      = alloc_granted;
  assign alloc.from_reserve = alloc_from_reserve;
  assign alloc.grant_base   = alloc_grant_base;
  assign alloc.defer_room   = alloc_defer_room;
  assign alloc.start_room   = alloc_start_room;
  assign alloc.mem_req      = mem_req;
  assign alloc.mem_we       = mem_we;
  assign alloc.mem_addr     = mem_addr;
  assign alloc.mem_wdata    = mem_wdata;

  always_comb begin
    assume (!alloc_ack || alloc.req);
  end

  always_ff @(posedge clk) begin
    if (past_valid && $past(rst_n && alloc.req && !alloc_ack)) begin
      assume (alloc.req);
    end
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      if (past_valid && $past(rst_n && mem_req[pool] && !alloc.mem_ack[pool])) begin
        assume (mem_req[pool] && mem_we[pool] == $past(mem_we[pool])
            && mem_addr[pool] == $past(mem_addr[pool])
            && mem_wdata[pool] == $past(mem_wdata[pool]));
      end
    end
  end

  // Make the publishing write only while the fence is open
  a_publish_fenced :
  assert property (@(posedge clk) !rst_n || !route_cmd.publish || route_cmd.fence_open);

  // Raise the publication exactly in the cycle its write is granted
  a_publish_written :
  assert property (@(posedge clk) !rst_n || !route_cmd.publish || write_ack);

  // Read only the root table and node levels 0 to 10, whatever the memories return
  a_walk_in_levels :
  assert property (@(posedge clk)
      !rst_n || !u_rupd.walk_req || u_rupd.walk_bank < BANK_W'(LEVELS)
      || u_rupd.walk_bank == BANK_W'(BANK_ROOT));

  // Complete a command that meets a row it must not follow with no write of its own
  logic wrote;

  always_ff @(posedge clk) begin
    if (!rst_n || route_cmd.done) begin
      wrote <= 1'b0;
    end else if (|(u_rupd.own_req & u_rupd.own_we & u_rupd.own_ack)) begin
      wrote <= 1'b1;
    end
  end

  a_bad_row_quiet :
  assert property (@(posedge clk)
      !rst_n || !route_cmd.done || route_cmd.status != ST_BAD_ROW || !wrote);

  // Reach the publishing write of a skip row split and of each kind of merge
  c_split_published :
  cover property (@(posedge clk) rst_n && route_cmd.publish && (u_rupd.skip_mode == SKIP_SPLIT));
  c_merge_node_published :
  cover property (@(posedge clk) rst_n && route_cmd.publish
      && (u_rupd.skip_mode == SKIP_MERGE_NODE));
  c_merge_survivor_published :
  cover property (@(posedge clk) rst_n && route_cmd.publish
      && (u_rupd.skip_mode == SKIP_MERGE_SURVIVOR));

endmodule

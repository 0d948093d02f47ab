// Route update unit with flat ports

module fhd_rupd_layout
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Route command link
    input  logic                       cmd_valid,
    output logic                       cmd_ready,
    input  logic [   $bits(cmd_t)-1:0] cmd_cmd,
    output logic                       cmd_done,
    output logic [$bits(status_e)-1:0] cmd_status,
    output logic [       DETAIL_W-1:0] cmd_detail,
    input  logic                       cmd_fence_open,
    output logic                       cmd_publish,

    // Root table update port
    output logic                    root_port_req,
    output logic                    root_port_we,
    output logic [ROOT_INDEX_W-1:0] root_port_addr,
    output logic [      ROOT_W-1:0] root_port_wdata,
    input  logic                    root_port_ack,
    input  logic                    root_port_rvalid,
    input  logic [      ROOT_W-1:0] root_port_rdata,

    // Node bank update ports
    output logic [LEVELS-1:0]                  node_port_req,
    output logic [LEVELS-1:0]                  node_port_we,
    output logic [LEVELS-1:0][NODE_ADDR_W-1:0] node_port_addr,
    output logic [LEVELS-1:0][NODE_PORT_W-1:0] node_port_wdata,
    input  logic [LEVELS-1:0]                  node_port_ack,
    input  logic [LEVELS-1:0]                  node_port_rvalid,
    input  logic [LEVELS-1:0][NODE_PORT_W-1:0] node_port_rdata,

    // Result table update port
    output logic                     result_port_req,
    output logic                     result_port_we,
    output logic [RESULT_ADDR_W-1:0] result_port_addr,
    output logic [     RESULT_W-1:0] result_port_wdata,
    input  logic                     result_port_ack,
    input  logic                     result_port_rvalid,
    input  logic [     RESULT_W-1:0] result_port_rdata,

    // Block requests
    output logic                    alloc_req,
    output logic [             1:0] alloc_op,
    output logic [      POOL_W-1:0] alloc_pool,
    output logic [     CLASS_W-1:0] alloc_size_class,
    output logic [BLOCK_ADDR_W-1:0] alloc_base,
    output logic                    alloc_use_reserve,
    output logic                    alloc_refill,
    output logic [     CLASS_W-1:0] alloc_refill_class,
    output logic [       POOLS-1:0] alloc_hold,
    output logic                    alloc_publish,
    input  logic                    alloc_ack,
    input  logic                    alloc_granted,
    input  logic                    alloc_from_reserve,
    input  logic [BLOCK_ADDR_W-1:0] alloc_grant_base,
    input  logic                    alloc_defer_room,
    input  logic                    alloc_start_room,

    // Tag and link words, one path per pool
    input  logic [POOLS-1:0]                   mem_req,
    input  logic [POOLS-1:0]                   mem_we,
    input  logic [POOLS-1:0][BLOCK_ADDR_W-1:0] mem_addr,
    input  logic [POOLS-1:0][ALLOC_WORD_W-1:0] mem_wdata,
    output logic [POOLS-1:0]                   mem_ack,
    output logic [POOLS-1:0]                   mem_rvalid,
    output logic [POOLS-1:0][ALLOC_WORD_W-1:0] mem_rdata
);

  fhd_cmd_if cmd ();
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

  // Connect the command link
  assign cmd.valid = cmd_valid;
  assign cmd.cmd = cmd_cmd;
  assign cmd.fence_open = cmd_fence_open;
  assign cmd_ready = cmd.ready;
  assign cmd_done = cmd.done;
  assign cmd_status = cmd.status;
  assign cmd_detail = cmd.detail;
  assign cmd_publish = cmd.publish;

  // Bring out the root table and result ports
  assign root_port_req = root_port.req;
  assign root_port_we = root_port.we;
  assign root_port_addr = root_port.addr;
  assign root_port_wdata = root_port.wdata;
  assign root_port.ack = root_port_ack;
  assign root_port.rvalid = root_port_rvalid;
  assign root_port.rdata = root_port_rdata;

  assign result_port_req = result_port.req;
  assign result_port_we = result_port.we;
  assign result_port_addr = result_port.addr;
  assign result_port_wdata = result_port.wdata;
  assign result_port.ack = result_port_ack;
  assign result_port.rvalid = result_port_rvalid;
  assign result_port.rdata = result_port_rdata;

  // Bring out the node bank ports
  for (genvar level = 0; level < LEVELS; level++) begin : g_node_port
    assign node_port_req[level] = node_port[level].req;
    assign node_port_we[level] = node_port[level].we;
    assign node_port_addr[level] = node_port[level].addr;
    assign node_port_wdata[level] = node_port[level].wdata;
    assign node_port[level].ack = node_port_ack[level];
    assign node_port[level].rvalid = node_port_rvalid[level];
    assign node_port[level].rdata = node_port_rdata[level];
  end

  // Connect the allocator link
  assign alloc_req = alloc.req;
  assign alloc_op = alloc.op;
  assign alloc_pool = alloc.pool;
  assign alloc_size_class = alloc.size_class;
  assign alloc_base = alloc.base;
  assign alloc_use_reserve = alloc.use_reserve;
  assign alloc_refill = alloc.refill;
  assign alloc_refill_class = alloc.refill_class;
  assign alloc_hold = alloc.hold;
  assign alloc_publish = alloc.publish;
  assign alloc.ack = alloc_ack;
  assign alloc.granted = alloc_granted;
  assign alloc.from_reserve = alloc_from_reserve;
  assign alloc.grant_base = alloc_grant_base;
  assign alloc.defer_room = alloc_defer_room;
  assign alloc.start_room = alloc_start_room;

  assign alloc.mem_req = mem_req;
  assign alloc.mem_we = mem_we;
  assign alloc.mem_addr = mem_addr;
  assign alloc.mem_wdata = mem_wdata;
  assign mem_ack = alloc.mem_ack;
  assign mem_rvalid = alloc.mem_rvalid;
  assign mem_rdata = alloc.mem_rdata;

  fhd_rupd u_rupd (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd),
      .root_port(root_port),
      .node_port(node_port),
      .result_port(result_port),
      .alloc(alloc)
  );

endmodule

// Route update bank ports with flat ports

module fhd_rupd_ports_layout
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Requests of the engine
    input  logic [BANKS-1:0]                   own_req,
    input  logic [BANKS-1:0]                   own_we,
    input  logic [BANKS-1:0][BLOCK_ADDR_W-1:0] own_addr,
    input  logic [BANKS-1:0][      WORD_W-1:0] own_wdata,
    output logic [BANKS-1:0]                   own_ack,
    output logic [BANKS-1:0]                   own_rvalid,
    output logic [BANKS-1:0][      WORD_W-1:0] bank_rdata,

    // Tag and link words of the allocator
    input  logic [POOLS-1:0]                   link_req,
    input  logic [POOLS-1:0]                   link_we,
    input  logic [POOLS-1:0][BLOCK_ADDR_W-1:0] link_addr,
    input  logic [POOLS-1:0][ALLOC_WORD_W-1:0] link_wdata,
    output logic [POOLS-1:0]                   link_ack,
    output logic [POOLS-1:0]                   link_rvalid,
    output logic [POOLS-1:0][ALLOC_WORD_W-1:0] link_rdata,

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
    input  logic [     RESULT_W-1:0] result_port_rdata
);

  logic [BLOCK_ADDR_W-1:0] request_addr [BANKS];
  logic [      WORD_W-1:0] request_wdata[BANKS];
  logic [      WORD_W-1:0] read_data    [BANKS];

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

  // Unpack the engine's requests and pack the read data
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign request_addr[bank] = own_addr[bank];
    assign request_wdata[bank] = own_wdata[bank];
    assign bank_rdata[bank] = read_data[bank];
  end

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

  fhd_rupd_ports u_ports (
      .clk(clk),
      .rst_n(rst_n),
      .own_req(own_req),
      .own_we(own_we),
      .own_addr(request_addr),
      .own_wdata(request_wdata),
      .own_ack(own_ack),
      .own_rvalid(own_rvalid),
      .bank_rdata(read_data),
      .link_req(link_req),
      .link_we(link_we),
      .link_addr(link_addr),
      .link_wdata(link_wdata),
      .link_ack(link_ack),
      .link_rvalid(link_rvalid),
      .link_rdata(link_rdata),
      .root_port(root_port),
      .node_port(node_port),
      .result_port(result_port)
  );

endmodule

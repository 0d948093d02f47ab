// Route update bank ports

module fhd_rupd_ports
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic              [       BANKS-1:0] own_req,
    input  logic              [       BANKS-1:0] own_we,
    input  logic              [BLOCK_ADDR_W-1:0] own_addr   [ BANKS],
    input  logic              [      NODE_W-1:0] own_wdata  [ BANKS],
    output logic              [       BANKS-1:0] own_ack,
    output logic              [       BANKS-1:0] own_rvalid,
    output logic              [      NODE_W-1:0] bank_rdata [ BANKS],
    input  logic                                 link_req,
    input  logic                                 link_we,
    input  logic              [      POOL_W-1:0] link_pool,
    input  logic              [BLOCK_ADDR_W-1:0] link_addr,
    input  link_t                                link_wdata,
    output logic                                 link_ack,
    output logic                                 link_rvalid,
    output link_t                                link_rdata,
           fhd_bank_if.engine                    root_port,
           fhd_bank_if.engine                    node_port  [LEVELS],
           fhd_bank_if.engine                    result_port
);

  logic [POOLS-1:0] pool_link_req;
  logic [POOLS-1:0] pool_link_ack;
  logic [POOLS-1:0] pool_link_rvalid;

  // Steer free-list link words to their pool
  for (genvar pool = 0; pool < POOLS; pool++) begin : g_link
    assign pool_link_req[pool] = link_req && (link_pool == POOL_W'(unsigned'(pool)));
  end

  for (genvar node_level = 0; node_level < LEVELS; node_level++) begin : g_node_port
    fhd_rupd_port_mux #(
        .PORT_ADDR_W(NODE_ADDR_W),
        .PORT_DATA_W(NODE_W),
        .WORD_W(NODE_W)
    ) u_mux (
        .clk(clk),
        .rst_n(rst_n),
        .own_req(own_req[node_level]),
        .own_we(own_we[node_level]),
        .own_addr(own_addr[node_level]),
        .own_wdata(own_wdata[node_level]),
        .own_ack(own_ack[node_level]),
        .own_rvalid(own_rvalid[node_level]),
        .link_req(pool_link_req[node_level]),
        .link_we(link_we),
        .link_addr(link_addr),
        .link_wdata(link_wdata),
        .link_ack(pool_link_ack[node_level]),
        .link_rvalid(pool_link_rvalid[node_level]),
        .rdata(bank_rdata[node_level]),
        .port(node_port[node_level])
    );
  end

  fhd_rupd_port_mux #(
      .PORT_ADDR_W(RESULT_ADDR_W),
      .PORT_DATA_W(RESULT_W),
      .WORD_W(NODE_W)
  ) u_result_mux (
      .clk(clk),
      .rst_n(rst_n),
      .own_req(own_req[POOL_RESULT]),
      .own_we(own_we[POOL_RESULT]),
      .own_addr(own_addr[POOL_RESULT]),
      .own_wdata(own_wdata[POOL_RESULT]),
      .own_ack(own_ack[POOL_RESULT]),
      .own_rvalid(own_rvalid[POOL_RESULT]),
      .link_req(pool_link_req[POOL_RESULT]),
      .link_we(link_we),
      .link_addr(link_addr),
      .link_wdata(link_wdata),
      .link_ack(pool_link_ack[POOL_RESULT]),
      .link_rvalid(pool_link_rvalid[POOL_RESULT]),
      .rdata(bank_rdata[POOL_RESULT]),
      .port(result_port)
  );

  // The root table is never shared with the allocator
  assign root_port.req = own_req[BANK_ROOT];
  assign root_port.we = own_we[BANK_ROOT];
  assign root_port.addr = ROOT_INDEX_W'(own_addr[BANK_ROOT]);
  assign root_port.wdata = ROOT_W'(own_wdata[BANK_ROOT]);
  assign own_ack[BANK_ROOT] = root_port.ack;
  assign own_rvalid[BANK_ROOT] = root_port.rvalid;
  assign bank_rdata[BANK_ROOT] = NODE_W'(root_port.rdata);

  // Return link words to the allocator
  always_comb begin
    link_ack = |pool_link_ack;
    link_rvalid = |pool_link_rvalid;
    link_rdata = '0;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      if (pool_link_rvalid[pool]) begin
        link_rdata = bank_rdata[pool][LINK_W-1:0];
      end
    end
  end

endmodule

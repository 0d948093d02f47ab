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
    input  logic              [      WORD_W-1:0] own_wdata  [ BANKS],
    output logic              [       BANKS-1:0] own_ack,
    output logic              [       BANKS-1:0] own_rvalid,
    output logic              [      WORD_W-1:0] bank_rdata [ BANKS],
    input  logic              [       POOLS-1:0]                   link_req,
    input  logic              [       POOLS-1:0]                   link_we,
    input  logic              [       POOLS-1:0][BLOCK_ADDR_W-1:0] link_addr,
    input  logic              [       POOLS-1:0][ALLOC_WORD_W-1:0] link_wdata,
    output logic              [       POOLS-1:0]                   link_ack,
    output logic              [       POOLS-1:0]                   link_rvalid,
    output logic              [       POOLS-1:0][ALLOC_WORD_W-1:0] link_rdata,
           fhd_bank_if.engine                    root_port,
           fhd_bank_if.engine                    node_port  [LEVELS],
           fhd_bank_if.engine                    result_port
);

  // The root table has no pool, so it never carries allocator words
  /* verilator lint_off UNUSEDSIGNAL */
  logic root_link_ack;
  logic root_link_rvalid;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar node_level = 0; node_level < LEVELS; node_level++) begin : g_node_port
    fhd_rupd_port_mux #(
        .PORT_ADDR_W(NODE_ADDR_W),
        .PORT_DATA_W(NODE_PORT_W),
        .WORD_W(WORD_W),
        .LATENCY(LAT_NODE)
    ) u_mux (
        .clk(clk),
        .rst_n(rst_n),
        .own_req(own_req[node_level]),
        .own_we(own_we[node_level]),
        .own_addr(own_addr[node_level]),
        .own_wdata(own_wdata[node_level]),
        .own_ack(own_ack[node_level]),
        .own_rvalid(own_rvalid[node_level]),
        .link_req(link_req[node_level]),
        .link_we(link_we[node_level]),
        .link_addr(link_addr[node_level]),
        .link_wdata(link_wdata[node_level]),
        .link_ack(link_ack[node_level]),
        .link_rvalid(link_rvalid[node_level]),
        .rdata(bank_rdata[node_level]),
        .port(node_port[node_level])
    );
  end

  fhd_rupd_port_mux #(
      .PORT_ADDR_W(RESULT_ADDR_W),
      .PORT_DATA_W(RESULT_W),
      .WORD_W(WORD_W),
      .LATENCY(LAT_RESULT)
  ) u_result_mux (
      .clk(clk),
      .rst_n(rst_n),
      .own_req(own_req[POOL_RESULT]),
      .own_we(own_we[POOL_RESULT]),
      .own_addr(own_addr[POOL_RESULT]),
      .own_wdata(own_wdata[POOL_RESULT]),
      .own_ack(own_ack[POOL_RESULT]),
      .own_rvalid(own_rvalid[POOL_RESULT]),
      .link_req(link_req[POOL_RESULT]),
      .link_we(link_we[POOL_RESULT]),
      .link_addr(link_addr[POOL_RESULT]),
      .link_wdata(link_wdata[POOL_RESULT]),
      .link_ack(link_ack[POOL_RESULT]),
      .link_rvalid(link_rvalid[POOL_RESULT]),
      .rdata(bank_rdata[POOL_RESULT]),
      .port(result_port)
  );

  fhd_rupd_port_mux #(
      .PORT_ADDR_W(ROOT_INDEX_W),
      .PORT_DATA_W(ROOT_W),
      .WORD_W(WORD_W),
      .LATENCY(LAT_ROOT)
  ) u_root_mux (
      .clk(clk),
      .rst_n(rst_n),
      .own_req(own_req[BANK_ROOT]),
      .own_we(own_we[BANK_ROOT]),
      .own_addr(own_addr[BANK_ROOT]),
      .own_wdata(own_wdata[BANK_ROOT]),
      .own_ack(own_ack[BANK_ROOT]),
      .own_rvalid(own_rvalid[BANK_ROOT]),
      .link_req(1'b0),
      .link_we(1'b0),
      .link_addr('0),
      .link_wdata('0),
      .link_ack(root_link_ack),
      .link_rvalid(root_link_rvalid),
      .rdata(bank_rdata[BANK_ROOT]),
      .port(root_port)
  );

  // Return tag and link words to the allocator
  for (genvar pool = 0; pool < POOLS; pool++) begin : g_link_rdata
    assign link_rdata[pool] = ALLOC_WORD_W'(bank_rdata[pool]);
  end

endmodule

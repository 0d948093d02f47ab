// Bank update port shared by the update engine and the allocator

module fhd_rupd_port_mux
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
#(
    parameter int unsigned PORT_ADDR_W = NODE_ADDR_W,
    parameter int unsigned PORT_DATA_W = NODE_PORT_W,
    parameter int unsigned WORD_W = NODE_PORT_W,
    parameter int unsigned LATENCY = LAT_NODE
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 own_req,
    input  logic                                 own_we,
    // Narrow banks use only the low bits of the shared address and data buses
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              [BLOCK_ADDR_W-1:0] own_addr,
    input  logic              [      WORD_W-1:0] own_wdata,
    output logic                                 own_ack,
    output logic                                 own_rvalid,
    input  logic                                 link_req,
    input  logic                                 link_we,
    input  logic              [BLOCK_ADDR_W-1:0] link_addr,
    input  logic              [ALLOC_WORD_W-1:0] link_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                 link_ack,
    output logic                                 link_rvalid,
    output logic              [      WORD_W-1:0] rdata,
           fhd_bank_if.engine                    port
);

  logic                   pick_link;
  logic                   req_q;
  logic                   we_q;
  logic                   owner_q;
  logic [PORT_ADDR_W-1:0] addr_q;
  logic [PORT_DATA_W-1:0] wdata_q;
  logic [    LATENCY-1:0] read_owner;

  // The engine's own accesses go first, and the allocator's tag and link words take the
  // update cycles the engine leaves
  assign pick_link = link_req && !own_req;

  // Register the request in front of the bank. A granted request leaves the register at once,
  // and the register loads again one cycle later, because the requester drops its request only
  // after it has seen the grant. The next update cycle is six cycles away, so nothing is lost.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q <= 1'b0;
      owner_q <= 1'b0;
    end else if (port.ack) begin
      req_q <= 1'b0;
    end else if (!req_q) begin
      req_q   <= own_req || link_req;
      owner_q <= pick_link;
    end
  end

  always_ff @(posedge clk) begin
    if (!req_q) begin
      we_q    <= pick_link ? link_we : own_we;
      addr_q  <= pick_link ? PORT_ADDR_W'(link_addr) : PORT_ADDR_W'(own_addr);
      wdata_q <= pick_link ? PORT_DATA_W'(link_wdata) : PORT_DATA_W'(own_wdata);
    end
  end

  assign port.req = req_q;
  assign port.we = we_q;
  assign port.addr = addr_q;
  assign port.wdata = wdata_q;

  assign own_ack = port.ack && !owner_q;
  assign link_ack = port.ack && owner_q;

  // Follow each grant's owner to its read data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_owner <= '0;
    end else begin
      read_owner <= {read_owner[LATENCY-2:0], owner_q};
    end
  end

  assign own_rvalid = port.rvalid && !read_owner[LATENCY-1];
  assign link_rvalid = port.rvalid && read_owner[LATENCY-1];
  assign rdata = WORD_W'(port.rdata);

endmodule

// Bank update port shared by the update engine and the allocator

module fhd_rupd_port_mux
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
#(
    parameter int unsigned PORT_ADDR_W = NODE_ADDR_W,
    parameter int unsigned PORT_DATA_W = NODE_W,
    parameter int unsigned WORD_W = NODE_W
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
    /* verilator lint_on UNUSEDSIGNAL */
    input  link_t                                link_wdata,
    output logic                                 link_ack,
    output logic                                 link_rvalid,
    output logic              [      WORD_W-1:0] rdata,
           fhd_bank_if.engine                    port
);

  logic held;
  logic held_owner;
  logic last_owner;
  logic read_owner;
  logic owner;

  // Keep a presented request with its owner until the grant, and alternate when both wait
  always_comb begin
    if (held) begin
      owner = held_owner;
    end else if (own_req && link_req) begin
      owner = !last_owner;
    end else begin
      owner = link_req;
    end
  end

  assign port.req = owner ? link_req : own_req;
  assign port.we = owner ? link_we : own_we;
  assign port.addr = owner ? PORT_ADDR_W'(link_addr) : PORT_ADDR_W'(own_addr);
  assign port.wdata = owner ? PORT_DATA_W'(link_wdata) : PORT_DATA_W'(own_wdata);

  assign own_ack = port.ack && !owner;
  assign link_ack = port.ack && owner;
  assign own_rvalid = port.rvalid && !read_owner;
  assign link_rvalid = port.rvalid && read_owner;
  assign rdata = WORD_W'(port.rdata);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_owner <= 1'b0;
      last_owner <= 1'b0;
      read_owner <= 1'b0;
    end else begin
      held <= port.req && !port.ack;
      held_owner <= owner;
      if (port.ack) begin
        last_owner <= owner;
        read_owner <= owner;
      end
    end
  end

endmodule

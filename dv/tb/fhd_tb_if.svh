// Testbench interfaces

interface fhd_tb_sys_if (
    input logic clk
);
  logic   rst_n;
  logic   irq;
  longint cycle;

  // Count cycles from time zero
  always @(posedge clk) cycle <= cycle + 1;
endinterface

interface fhd_tb_key_if (
    input logic clk
);
  logic         key_valid;
  logic         key_ready;
  logic [  7:0] key_tag;
  logic [  9:0] key_vrf;
  logic         key_family;
  logic [127:0] key_src;
  logic [127:0] key_dst;
  logic [  7:0] key_proto;
  logic [ 15:0] key_sport;
  logic [ 15:0] key_dport;
  logic [  5:0] key_dscp;
endinterface

interface fhd_tb_res_if (
    input logic clk
);
  logic        res_valid;
  logic [ 7:0] res_tag;
  logic        res_route_hit;
  logic        res_host_hit;
  logic [19:0] res_next_hop;
  logic        res_acl_hit;
  logic [ 7:0] res_acl_action;
  logic [13:0] res_acl_rule;
endinterface

interface fhd_tb_stream_if (
    input logic clk
);
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic        tlast;
endinterface

interface fhd_tb_axil_if (
    input logic clk
);
  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
endinterface

// Test-only access to the node, result and root table simulation models, served by fhd_tb
interface fhd_tb_backdoor_if (
    input logic clk
);
  int unsigned         request;
  int unsigned         served;
  int unsigned         op;
  int unsigned         bank;
  int unsigned         row;
  logic        [226:0] wdata;
  logic        [226:0] rdata;
  longint              checksum;
endinterface

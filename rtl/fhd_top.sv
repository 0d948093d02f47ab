// Figurehead-FIB route and ACL lookup engine

module fhd_top
  import fhd_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,

    // Packet keys
    input  logic                             key_valid,
    output logic                             key_ready,
    input  logic [TAG_W-1:0]                 key_tag,
    input  logic [VRF_W-1:0]                 key_vrf,
    input  logic                             key_family,
    input  logic [ADDR_W-1:0]                key_src,
    input  logic [ADDR_W-1:0]                key_dst,
    input  logic [PROTO_W-1:0]               key_proto,
    input  logic [PORT_W-1:0]                key_sport,
    input  logic [PORT_W-1:0]                key_dport,
    input  logic [DSCP_W-1:0]                key_dscp,

    // Lookup results
    output logic                             res_valid,
    output logic [TAG_W-1:0]                 res_tag,
    output logic                             res_route_hit,
    output logic                             res_host_hit,
    output logic [NEXT_HOP_W-1:0]            res_next_hop,
    output logic                             res_acl_hit,
    output logic [ACTION_W-1:0]              res_acl_action,
    output logic [RULE_ID_W-1:0]             res_acl_rule,

    // Command stream
    input  logic                             s_cmd_tvalid,
    output logic                             s_cmd_tready,
    input  logic [CMD_BEAT_W-1:0]            s_cmd_tdata,
    input  logic                             s_cmd_tlast,

    // Completion stream
    output logic                             m_cpl_tvalid,
    input  logic                             m_cpl_tready,
    output logic [CMD_BEAT_W-1:0]            m_cpl_tdata,
    output logic                             m_cpl_tlast,

    // Register access
    input  logic                             s_axil_awvalid,
    output logic                             s_axil_awready,
    input  logic [REG_ADDR_W-1:0]            s_axil_awaddr,
    input  logic [2:0]                       s_axil_awprot,
    input  logic                             s_axil_wvalid,
    output logic                             s_axil_wready,
    input  logic [REG_DATA_W-1:0]            s_axil_wdata,
    input  logic [REG_DATA_W/8-1:0]          s_axil_wstrb,
    output logic                             s_axil_bvalid,
    input  logic                             s_axil_bready,
    output logic [1:0]                       s_axil_bresp,
    input  logic                             s_axil_arvalid,
    output logic                             s_axil_arready,
    input  logic [REG_ADDR_W-1:0]            s_axil_araddr,
    input  logic [2:0]                       s_axil_arprot,
    output logic                             s_axil_rvalid,
    input  logic                             s_axil_rready,
    output logic [REG_DATA_W-1:0]            s_axil_rdata,
    output logic [1:0]                       s_axil_rresp,

    output logic                             irq
);

  key_t    key_in;
  result_t result;

  // Unit links
  fhd_slot_if slot ();
  fhd_cfg_if cfg ();
  fhd_walk_if walk ();
  fhd_probe_if probe ();
  fhd_host_if host ();
  fhd_best_if best ();
  fhd_acl_out_if verdict ();
  fhd_stash_if stash ();
  fhd_stat_if stat ();
  fhd_cmd_if route_cmd ();
  fhd_cmd_if acl_cmd ();
  fhd_alloc_if alloc_link ();

  // Table update ports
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
  fhd_bank_if #(
      .ADDR_W(HOST_INDEX_W),
      .DATA_W(HOST_ROW_W)
  ) host_port[HOST_WAYS] ();
  fhd_bank_if #(
      .ADDR_W(ACL_INDEX_W),
      .DATA_W(ACL_ROW_W)
  ) acl_port[ACL_BANKS] ();

  assign key_in = '{
          tag: key_tag,
          vrf: key_vrf,
          family: family_e'(key_family),
          src: key_src,
          dst: key_dst,
          proto: key_proto,
          sport: key_sport,
          dport: key_dport,
          dscp: key_dscp
      };

  fhd_ctl u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .key_valid(key_valid),
      .key_ready(key_ready),
      .s_cmd_tvalid(s_cmd_tvalid),
      .s_cmd_tready(s_cmd_tready),
      .s_cmd_tdata(s_cmd_tdata),
      .s_cmd_tlast(s_cmd_tlast),
      .m_cpl_tvalid(m_cpl_tvalid),
      .m_cpl_tready(m_cpl_tready),
      .m_cpl_tdata(m_cpl_tdata),
      .m_cpl_tlast(m_cpl_tlast),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .slot(slot),
      .route_cmd(route_cmd),
      .acl_cmd(acl_cmd),
      .stat(stat)
  );

  fhd_key u_key (
      .clk(clk),
      .rst_n(rst_n),
      .key_valid(key_valid),
      .key_ready(key_ready),
      .key_in(key_in),
      .slot(slot),
      .cfg(cfg),
      .root_port(root_port),
      .walk(walk),
      .probe(probe),
      .host(host)
  );

  fhd_trie u_trie (
      .clk(clk),
      .rst_n(rst_n),
      .slot(slot),
      .walk(walk),
      .node_port(node_port),
      .best(best)
  );

  fhd_acl u_acl (
      .clk(clk),
      .rst_n(rst_n),
      .slot(slot),
      .cfg(cfg),
      .probe(probe),
      .acl_port(acl_port),
      .stash(stash),
      .verdict(verdict)
  );

  fhd_res u_res (
      .clk(clk),
      .rst_n(rst_n),
      .slot(slot),
      .host(host),
      .best(best),
      .verdict(verdict),
      .result_port(result_port),
      .host_port(host_port),
      .res_valid(res_valid),
      .result(result)
  );

  fhd_rupd u_rupd (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(route_cmd),
      .root_port(root_port),
      .node_port(node_port),
      .result_port(result_port),
      .alloc(alloc_link)
  );

  fhd_alloc u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .link(alloc_link),
      .stat(stat)
  );

  fhd_aupd u_aupd (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(acl_cmd),
      .cfg(cfg),
      .acl_port(acl_port),
      .host_port(host_port),
      .stash(stash),
      .stat(stat)
  );

  assign res_tag = result.tag;
  assign res_route_hit = result.route_hit;
  assign res_host_hit = result.host_hit;
  assign res_next_hop = result.next_hop;
  assign res_acl_hit = result.acl_hit;
  assign res_acl_action = result.acl_action;
  assign res_acl_rule = result.acl_rule;

endmodule

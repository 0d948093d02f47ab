// ACL and host update unit with flat ports

module fhd_aupd_layout
  import fhd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ACL command link
    input  logic                       cmd_valid,
    output logic                       cmd_ready,
    input  logic [   $bits(cmd_t)-1:0] cmd_cmd,
    output logic                       cmd_done,
    output logic [$bits(status_e)-1:0] cmd_status,
    output logic [       DETAIL_W-1:0] cmd_detail,
    input  logic                       cmd_fence_open,
    output logic                       cmd_publish,

    // Tuple mask and range checker writes
    output logic                                                  cfg_tuple_we,
    output logic [           TUPLE_W-1:0]                         cfg_tuple_index,
    output logic [$bits(tuple_cfg_t)-1:0]                         cfg_tuple_value,
    output logic                                                  cfg_range_we,
    output logic [     RANGE_INDEX_W-1:0]                         cfg_range_index,
    output logic [$bits(range_cfg_t)-1:0]                         cfg_range_value,
    input  logic [        ACL_TUPLES-1:0][$bits(tuple_cfg_t)-1:0] cfg_tuples,
    input  logic [            RANGES-1:0][$bits(range_cfg_t)-1:0] cfg_ranges,

    // ACL bank update ports
    output logic [ACL_BANKS-1:0]                  acl_port_req,
    output logic [ACL_BANKS-1:0]                  acl_port_we,
    output logic [ACL_BANKS-1:0][ACL_INDEX_W-1:0] acl_port_addr,
    output logic [ACL_BANKS-1:0][  ACL_ROW_W-1:0] acl_port_wdata,
    input  logic [ACL_BANKS-1:0]                  acl_port_ack,
    input  logic [ACL_BANKS-1:0]                  acl_port_rvalid,
    input  logic [ACL_BANKS-1:0][  ACL_ROW_W-1:0] acl_port_rdata,

    // Host table update ports
    output logic [HOST_WAYS-1:0]                   host_port_req,
    output logic [HOST_WAYS-1:0]                   host_port_we,
    output logic [HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_port_addr,
    output logic [HOST_WAYS-1:0][  HOST_ROW_W-1:0] host_port_wdata,
    input  logic [HOST_WAYS-1:0]                   host_port_ack,
    input  logic [HOST_WAYS-1:0]                   host_port_rvalid,
    input  logic [HOST_WAYS-1:0][  HOST_ROW_W-1:0] host_port_rdata,

    // Stash write and read ports and contents
    output logic                                                      stash_wr_req,
    output logic [       STASH_INDEX_W-1:0]                           stash_wr_index,
    output logic [$bits(stash_entry_t)-1:0]                           stash_wr_entry,
    input  logic                                                      stash_wr_ack,
    output logic                                                      stash_rd_req,
    output logic [       STASH_INDEX_W-1:0]                           stash_rd_index,
    input  logic                                                      stash_rd_valid,
    input  logic [   $bits(acl_rule_t)-1:0]                           stash_rd_rule,
    input  logic [       STASH_ENTRIES-1:0][$bits(stash_entry_t)-1:0] stash_entries,

    // Occupancy
    output logic [STASH_COUNT_W-1:0] stat_stash_used
);

  fhd_cmd_if cmd ();
  fhd_cfg_if cfg ();
  fhd_stash_if stash ();
  fhd_stat_if stat ();
  fhd_bank_if #(
      .ADDR_W(ACL_INDEX_W),
      .DATA_W(ACL_ROW_W)
  ) acl_port[ACL_BANKS] ();
  fhd_bank_if #(
      .ADDR_W(HOST_INDEX_W),
      .DATA_W(HOST_ROW_W)
  ) host_port[HOST_WAYS] ();

  // Connect the command link
  assign cmd.valid = cmd_valid;
  assign cmd.cmd = cmd_cmd;
  assign cmd.fence_open = cmd_fence_open;
  assign cmd_ready = cmd.ready;
  assign cmd_done = cmd.done;
  assign cmd_status = cmd.status;
  assign cmd_detail = cmd.detail;
  assign cmd_publish = cmd.publish;

  // Bring out the configuration writes
  assign cfg_tuple_we = cfg.tuple_we;
  assign cfg_tuple_index = cfg.tuple_index;
  assign cfg_tuple_value = cfg.tuple_value;
  assign cfg_range_we = cfg.range_we;
  assign cfg_range_index = cfg.range_index;
  assign cfg_range_value = cfg.range_value;
  assign cfg.tuples = cfg_tuples;
  assign cfg.ranges = cfg_ranges;

  // Bring out the ACL bank ports
  for (genvar bank = 0; bank < ACL_BANKS; bank++) begin : g_acl_port
    assign acl_port_req[bank] = acl_port[bank].req;
    assign acl_port_we[bank] = acl_port[bank].we;
    assign acl_port_addr[bank] = acl_port[bank].addr;
    assign acl_port_wdata[bank] = acl_port[bank].wdata;
    assign acl_port[bank].ack = acl_port_ack[bank];
    assign acl_port[bank].rvalid = acl_port_rvalid[bank];
    assign acl_port[bank].rdata = acl_port_rdata[bank];
  end

  // Bring out the host table ports
  for (genvar way = 0; way < HOST_WAYS; way++) begin : g_host_port
    assign host_port_req[way] = host_port[way].req;
    assign host_port_we[way] = host_port[way].we;
    assign host_port_addr[way] = host_port[way].addr;
    assign host_port_wdata[way] = host_port[way].wdata;
    assign host_port[way].ack = host_port_ack[way];
    assign host_port[way].rvalid = host_port_rvalid[way];
    assign host_port[way].rdata = host_port_rdata[way];
  end

  // Bring out the stash
  assign stash_wr_req = stash.wr_req;
  assign stash_wr_index = stash.wr_index;
  assign stash_wr_entry = stash.wr_entry;
  assign stash.wr_ack = stash_wr_ack;
  assign stash_rd_req = stash.rd_req;
  assign stash_rd_index = stash.rd_index;
  assign stash.rd_valid = stash_rd_valid;
  assign stash.rd_rule = stash_rd_rule;
  assign stash.entries = stash_entries;

  assign stat_stash_used = stat.stash_used;

  fhd_aupd u_aupd (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd),
      .cfg(cfg),
      .acl_port(acl_port),
      .host_port(host_port),
      .stash(stash),
      .stat(stat)
  );

endmodule

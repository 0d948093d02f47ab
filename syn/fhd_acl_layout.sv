// ACL unit with flat ports

module fhd_acl_layout
  import fhd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot phase
    input logic [    PHASE_W-1:0] slot_phase,
    input logic                   slot_sweep,
    input logic [SWEEP_ROW_W-1:0] slot_sweep_row,

    // Tuple masks and range checkers
    input logic [ACL_TUPLES-1:0][$bits(tuple_cfg_t)-1:0] cfg_tuples,
    input logic [    RANGES-1:0][$bits(range_cfg_t)-1:0] cfg_ranges,

    // ACL probe
    input logic                                         probe_valid,
    input logic [$bits(acl_key_t)-1:0]                  probe_key,
    input logic [      ACL_TUPLES-1:0]                  probe_tuple_active,
    input logic [          RANGES-1:0]                  probe_range_hit,
    input logic [       ACL_BANKS-1:0][ACL_INDEX_W-1:0] probe_bucket,

    // ACL bank update ports
    input  logic [ACL_BANKS-1:0]                  acl_port_req,
    input  logic [ACL_BANKS-1:0]                  acl_port_we,
    input  logic [ACL_BANKS-1:0][ACL_INDEX_W-1:0] acl_port_addr,
    input  logic [ACL_BANKS-1:0][  ACL_ROW_W-1:0] acl_port_wdata,
    output logic [ACL_BANKS-1:0]                  acl_port_ack,
    output logic [ACL_BANKS-1:0]                  acl_port_rvalid,
    output logic [ACL_BANKS-1:0][  ACL_ROW_W-1:0] acl_port_rdata,

    // Stash write and read ports and contents
    input  logic                                                      stash_wr_req,
    input  logic [       STASH_INDEX_W-1:0]                           stash_wr_index,
    input  logic [$bits(stash_entry_t)-1:0]                           stash_wr_entry,
    output logic                                                      stash_wr_ack,
    input  logic                                                      stash_rd_req,
    input  logic [       STASH_INDEX_W-1:0]                           stash_rd_index,
    output logic                                                      stash_rd_valid,
    output logic [   $bits(acl_rule_t)-1:0]                           stash_rd_rule,
    output logic [       STASH_ENTRIES-1:0][$bits(stash_entry_t)-1:0] stash_entries,

    // ACL verdict
    output logic                 verdict_valid,
    output logic                 verdict_hit,
    output logic [RULE_ID_W-1:0] verdict_rule_id,
    output logic [ ACTION_W-1:0] verdict_action
);

  fhd_slot_if slot ();
  fhd_cfg_if cfg ();
  fhd_probe_if probe ();
  fhd_stash_if stash ();
  fhd_acl_out_if verdict ();
  fhd_bank_if #(
      .ADDR_W(ACL_INDEX_W),
      .DATA_W(ACL_ROW_W)
  ) acl_port[ACL_BANKS] ();

  // Drive the unit inputs
  assign slot.phase = slot_phase;
  assign slot.sweep = slot_sweep;
  assign slot.sweep_row = slot_sweep_row;

  assign cfg.tuples = cfg_tuples;
  assign cfg.ranges = cfg_ranges;

  assign probe.valid = probe_valid;
  assign probe.key = probe_key;
  assign probe.tuple_active = probe_tuple_active;
  assign probe.range_hit = probe_range_hit;
  assign probe.bucket = probe_bucket;

  // Bring out the ACL bank ports
  for (genvar bank = 0; bank < ACL_BANKS; bank++) begin : g_acl_port
    assign acl_port[bank].req = acl_port_req[bank];
    assign acl_port[bank].we = acl_port_we[bank];
    assign acl_port[bank].addr = acl_port_addr[bank];
    assign acl_port[bank].wdata = acl_port_wdata[bank];
    assign acl_port_ack[bank] = acl_port[bank].ack;
    assign acl_port_rvalid[bank] = acl_port[bank].rvalid;
    assign acl_port_rdata[bank] = acl_port[bank].rdata;
  end

  // Bring out the stash
  assign stash.wr_req = stash_wr_req;
  assign stash.wr_index = stash_wr_index;
  assign stash.wr_entry = stash_wr_entry;
  assign stash_wr_ack = stash.wr_ack;
  assign stash.rd_req = stash_rd_req;
  assign stash.rd_index = stash_rd_index;
  assign stash_rd_valid = stash.rd_valid;
  assign stash_rd_rule = stash.rd_rule;
  assign stash_entries = stash.entries;

  assign verdict_valid = verdict.valid;
  assign verdict_hit = verdict.hit;
  assign verdict_rule_id = verdict.rule_id;
  assign verdict_action = verdict.action;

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

endmodule

// ACL stash with flat ports

module fhd_acl_stash_layout
  import fhd_pkg::*;
  import fhd_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot phase
    input logic [    PHASE_W-1:0] slot_phase,
    input logic                   slot_sweep,
    input logic [SWEEP_ROW_W-1:0] slot_sweep_row,

    // Stash write and read ports
    input  logic                            stash_wr_req,
    input  logic [       STASH_INDEX_W-1:0] stash_wr_index,
    input  logic [$bits(stash_entry_t)-1:0] stash_wr_entry,
    output logic                            stash_wr_ack,
    input  logic                            stash_rd_req,
    input  logic [       STASH_INDEX_W-1:0] stash_rd_index,
    output logic                            stash_rd_valid,
    output logic [   $bits(acl_rule_t)-1:0] stash_rd_rule,

    // Fields of every entry that the stash search reads
    output logic [STASH_ENTRIES-1:0]                                          entry_valid,
    output logic [STASH_ENTRIES-1:0][           TUPLE_W-1:0]                  entry_tuple,
    output logic [STASH_ENTRIES-1:0][          ACL_WAYS-1:0][ACL_INDEX_W-1:0] entry_bucket,
    output logic [STASH_ENTRIES-1:0][$bits(range_ref_t)-1:0]                  entry_range0,
    output logic [STASH_ENTRIES-1:0][$bits(range_ref_t)-1:0]                  entry_range1,

    // Probe, one cycle after the ACL probe
    input logic                        probe_valid,
    input logic [$bits(acl_key_t)-1:0] probe_key,
    input logic [      ACL_TUPLES-1:0] probe_tuple_active,
    input logic [          RANGES-1:0] probe_range_hit,

    // Stash winners
    output logic [STASH_WINNERS-1:0][$bits(acl_candidate_t)-1:0] candidates
);

  fhd_slot_if slot ();
  fhd_stash_if stash ();

  acl_candidate_t [STASH_WINNERS-1:0] winners;

  // Drive the unit inputs
  assign slot.phase = slot_phase;
  assign slot.sweep = slot_sweep;
  assign slot.sweep_row = slot_sweep_row;

  // Bring out the stash
  assign stash.wr_req = stash_wr_req;
  assign stash.wr_index = stash_wr_index;
  assign stash.wr_entry = stash_wr_entry;
  assign stash_wr_ack = stash.wr_ack;
  assign stash.rd_req = stash_rd_req;
  assign stash.rd_index = stash_rd_index;
  assign stash_rd_valid = stash.rd_valid;
  assign stash_rd_rule = stash.rd_rule;

  // Bring out only the entry fields that the update engine reads. The rest of each entry has no
  // reader outside the stash, so synthesis of the whole block drops those outputs, and as ports
  // here they would add about 5,300 pins that the block does not have.
  for (genvar entry = 0; entry < STASH_ENTRIES; entry++) begin : g_entry
    assign entry_valid[entry]  = stash.entries[entry].valid;
    assign entry_tuple[entry]  = stash.entries[entry].tuple;
    assign entry_bucket[entry] = stash.entries[entry].bucket;
    assign entry_range0[entry] = stash.entries[entry].rule.range0;
    assign entry_range1[entry] = stash.entries[entry].rule.range1;
  end

  assign candidates = winners;

  fhd_acl_stash u_stash (
      .clk(clk),
      .rst_n(rst_n),
      .slot(slot),
      .stash(stash),
      .probe_valid(probe_valid),
      .key(acl_key_t'(probe_key)),
      .tuple_active(probe_tuple_active),
      .range_hit(probe_range_hit),
      .candidates(winners)
  );

endmodule

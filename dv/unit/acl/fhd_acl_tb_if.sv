// ACL unit testbench signals

interface fhd_acl_tb_if (
    input logic clk
);
  import fhd_pkg::*;

  // Slot and reset
  logic                                              rst_n = 1'b0;
  logic         [      PHASE_W-1:0]                  phase = '0;
  logic                                              sweep = 1'b0;
  logic         [  SWEEP_ROW_W-1:0]                  sweep_row = '0;

  // Configuration stub
  tuple_cfg_t   [   ACL_TUPLES-1:0]                  tuples = '0;
  range_cfg_t   [       RANGES-1:0]                  ranges = '0;

  // Probe from the key stage
  logic                                              probe_valid = 1'b0;
  acl_key_t                                          probe_key = '0;
  logic         [   ACL_TUPLES-1:0]                  tuple_active = '0;
  logic         [       RANGES-1:0]                  range_hit = '0;
  logic         [    ACL_BANKS-1:0][ACL_INDEX_W-1:0] bucket = '0;

  // Bank update ports
  logic         [    ACL_BANKS-1:0]                  bank_req = '0;
  logic         [    ACL_BANKS-1:0]                  bank_we = '0;
  logic         [    ACL_BANKS-1:0][ACL_INDEX_W-1:0] bank_addr = '0;
  acl_row_t     [    ACL_BANKS-1:0]                  bank_wdata = '0;
  logic         [    ACL_BANKS-1:0]                  bank_ack;

  // Stash port
  logic                                              stash_req = 1'b0;
  logic         [STASH_INDEX_W-1:0]                  stash_index = '0;
  stash_entry_t                                      stash_entry = '0;
  logic                                              stash_ack;
  stash_entry_t [STASH_ENTRIES-1:0]                  stash_entries;

  // Verdict
  logic                                              verdict_valid;
  logic                                              verdict_hit;
  logic         [    RULE_ID_W-1:0]                  verdict_rule_id;
  logic         [     ACTION_W-1:0]                  verdict_action;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output rst_n, phase, sweep, sweep_row;
    output tuples, ranges;
    output probe_valid, probe_key, tuple_active, range_hit, bucket;
    output bank_req, bank_we, bank_addr, bank_wdata;
    output stash_req, stash_index, stash_entry;
    input bank_ack, stash_ack, stash_entries;
    input verdict_valid, verdict_hit, verdict_rule_id, verdict_action;
  endclocking
endinterface

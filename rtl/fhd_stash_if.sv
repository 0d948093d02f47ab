// Stash write and read ports and contents

interface fhd_stash_if;
  import fhd_pkg::*;

  logic                             wr_req;
  logic         [STASH_INDEX_W-1:0] wr_index;
  stash_entry_t                     wr_entry;
  logic                             wr_ack;
  logic                             rd_req;
  logic         [STASH_INDEX_W-1:0] rd_index;
  logic                             rd_valid;
  acl_rule_t                        rd_rule;
  stash_entry_t [STASH_ENTRIES-1:0] entries;

  modport engine(
      output wr_req, wr_index, wr_entry, rd_req, rd_index,
      input wr_ack, rd_valid, rd_rule, entries
  );
  modport acl(
      input wr_req, wr_index, wr_entry, rd_req, rd_index,
      output wr_ack, rd_valid, rd_rule, entries
  );
endinterface

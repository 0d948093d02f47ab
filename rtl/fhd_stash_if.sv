// Stash write port and contents

interface fhd_stash_if;
  import fhd_pkg::*;

  logic                               wr_req;
  logic [STASH_INDEX_W-1:0]           wr_index;
  stash_entry_t                       wr_entry;
  logic                               wr_ack;
  stash_entry_t [STASH_ENTRIES-1:0]   entries;

  modport engine(output wr_req, wr_index, wr_entry, input wr_ack, entries);
  modport acl(input wr_req, wr_index, wr_entry, output wr_ack, entries);
endinterface

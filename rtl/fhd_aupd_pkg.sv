// ACL and host update engine definitions

package fhd_aupd_pkg;
  import fhd_pkg::*;

  // Cuckoo path search
  localparam int unsigned SEARCH_WAYS = 2;
  localparam int unsigned SEARCH_SLOTS = 2;
`ifdef FHD_FORMAL_MOVE
  // Two rows per way hold four buckets, and the longest path through them is two moves
  localparam int unsigned MAX_READS = 4;
  localparam int unsigned MAX_MOVES = 2;
`elsif FHD_FORMAL
  localparam int unsigned MAX_READS = 16;
  localparam int unsigned MAX_MOVES = 4;
`else
  localparam int unsigned MAX_READS = 128;
  localparam int unsigned MAX_MOVES = 32;
`endif
  localparam int unsigned WAY_NODES = MAX_READS / SEARCH_WAYS;
  localparam int unsigned SEARCH_NODE_W = $clog2(WAY_NODES);
  localparam int unsigned NODE_COUNT_W = SEARCH_NODE_W + 1;
  localparam int unsigned MOVES_W = DETAIL_MOVES_W;
  localparam int unsigned READS_W = $clog2(MAX_READS + 1);
  localparam int unsigned HASH_LATENCY = 2;

  // Bucket indices are held at the host table width, which is the wider one
  localparam int unsigned BUCKET_W = HOST_INDEX_W;

  // Low bucket index bits that select an ACL row
  localparam int unsigned ACL_ROW_SELECT_W = $clog2(ACL_ROWS);

  // Banks of each way, by bank index
  localparam logic [ACL_BANKS-1:0] WAY0_BANKS = {(ACL_BANKS / 2) {2'b01}};
  localparam logic [SEARCH_WAYS-1:0][ACL_BANKS-1:0] WAY_BANKS = {~WAY0_BANKS, WAY0_BANKS};

  // Command steps
  typedef enum logic [4:0] {
    S_IDLE,
    S_CHECK,
    S_HASH,
    S_READ,
    S_MATCH,
    S_PLACE,
    S_SEARCH,
    S_MOVE_READ,
    S_MOVE_WAIT,
    S_MOVE_BUILD,
    S_MOVE_WRITE,
    S_MOVE_STEP,
    S_WRITE,
    S_REFILL_BUILD,
    S_REFILL,
    S_STASH,
    S_CONFIG,
    S_DRAIN,
    S_FINISH
  } aupd_state_e;

  // Decoded opcode of the command in flight
  typedef struct packed {
    logic acl_insert;
    logic acl_delete;
    logic host_insert;
    logic host_replace;
    logic host_delete;
    logic tuple_mask;
    logic range_write;
    logic host;
    logic insert;
  } aupd_op_t;

  // A visited bucket and the slot of its parent whose entry would move into it
  typedef struct packed {
    logic [BUCKET_W-1:0]      bucket;
    logic [SEARCH_NODE_W-1:0] parent;
    logic                     parent_slot;
    logic [MOVES_W-1:0]       depth;
  } search_node_t;

endpackage

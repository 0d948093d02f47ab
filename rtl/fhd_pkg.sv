// Figurehead-FIB shared definitions

package fhd_pkg;

  // Slot arbiter
  localparam int unsigned SLOT_PERIOD = 6;
  localparam int unsigned PHASE_W = 3;
  localparam logic [PHASE_W-1:0] GAP_PHASE = 3'd5;

  // Memory read latency, from a request at the wrapper port to its registered read data. A
  // memory of more than eight tile groups registers its read data once more across groups.
  localparam int unsigned TILE_GROUP_TILES = 8;
  localparam int unsigned RAM_LATENCY = 3;
  localparam int unsigned RAM_DEEP_LATENCY = 4;
  localparam int unsigned MACRO_MAX_BITS = 4096;
  localparam int unsigned SHALLOW_MAX_ROWS = 512;
  localparam int unsigned SHALLOW_TILE_ROWS = 256;
  localparam int unsigned SHALLOW_TILE_WIDTH = 256;
  localparam int unsigned DEEP_TILE_ROWS = 2048;
  localparam int unsigned DEEP_TILE_WIDTH = 39;

  function automatic int unsigned ram_tile_rows(input int unsigned rows);
    return (rows <= SHALLOW_MAX_ROWS) ? SHALLOW_TILE_ROWS : DEEP_TILE_ROWS;
  endfunction

  function automatic int unsigned ram_tile_width(input int unsigned rows);
    return (rows <= SHALLOW_MAX_ROWS) ? SHALLOW_TILE_WIDTH : DEEP_TILE_WIDTH;
  endfunction

  // Tile groups stacked in depth, each at most eight tiles of one column
  function automatic int unsigned ram_groups(input int unsigned rows);
    int unsigned depth_tiles;
    depth_tiles = (rows + ram_tile_rows(rows) - 1) / ram_tile_rows(rows);
    return (depth_tiles + TILE_GROUP_TILES - 1) / TILE_GROUP_TILES;
  endfunction

  function automatic int unsigned ram_min_latency(input int unsigned rows, input int unsigned width);
    if (rows * width <= MACRO_MAX_BITS || ram_groups(rows) <= TILE_GROUP_TILES) begin
      return RAM_LATENCY;
    end
    return RAM_DEEP_LATENCY;
  endfunction

  // Read latency of each table memory
  localparam int unsigned LAT_ROOT = RAM_LATENCY;
  localparam int unsigned LAT_NODE = RAM_LATENCY;
  localparam int unsigned LAT_RESULT = RAM_DEEP_LATENCY;
  localparam int unsigned LAT_HOST = RAM_LATENCY;
  localparam int unsigned LAT_ACL = RAM_LATENCY;

  // Update ordering
  localparam int unsigned PUBLISH_FENCE = 48;
  localparam int unsigned FREE_DELAY = 64;
  localparam int unsigned ACL_DRAIN = 48;

  // Update cycle of a memory accessed by lookups at the given offset
  function automatic logic [PHASE_W-1:0] update_phase(input int unsigned offset);
    return PHASE_W'((32'(GAP_PHASE) + offset) % SLOT_PERIOD);
  endfunction

  // Key fields
  localparam int unsigned TAG_W = 8;
  localparam int unsigned VRF_W = 10;
  localparam int unsigned ADDR_W = 128;
  localparam int unsigned V4_ADDR_W = 32;
  localparam int unsigned PROTO_W = 8;
  localparam int unsigned PORT_W = 16;
  localparam int unsigned DSCP_W = 6;
  localparam int unsigned NEXT_HOP_W = 20;
  localparam int unsigned ACTION_W = 8;
  localparam int unsigned RULE_ID_W = 14;
  localparam int unsigned PRIO_W = 16;

  typedef enum logic {
    FAMILY_V4 = 1'b0,
    FAMILY_V6 = 1'b1
  } family_e;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [VRF_W-1:0]   vrf;
    family_e            family;
    logic [ADDR_W-1:0]  src;
    logic [ADDR_W-1:0]  dst;
    logic [PROTO_W-1:0] proto;
    logic [PORT_W-1:0]  sport;
    logic [PORT_W-1:0]  dport;
    logic [DSCP_W-1:0]  dscp;
  } key_t;

  // ACL match key, IPv4 addresses zero-extended
  typedef struct packed {
    logic [VRF_W-1:0]   vrf;
    logic [ADDR_W-1:0]  src;
    logic [ADDR_W-1:0]  dst;
    logic [PROTO_W-1:0] proto;
    logic [PORT_W-1:0]  sport;
    logic [PORT_W-1:0]  dport;
    logic [DSCP_W-1:0]  dscp;
  } acl_key_t;

  localparam int unsigned ACL_KEY_W = $bits(acl_key_t);

  // Trie geometry
  localparam int unsigned TRIE_KEY_W = 66;
  localparam int unsigned STRIDE = 6;
  localparam int unsigned LEVELS = 11;
  localparam int unsigned V4_KEY_OFFSET = 5;
  localparam int unsigned MAX_V4_LENGTH = 32;
  localparam int unsigned MAX_V6_LENGTH = 66;
  localparam int unsigned PREFIX_LEN_W = 8;
  localparam int unsigned INT_BITMAP_W = 63;
  localparam int unsigned EXT_BITMAP_W = 64;
  localparam int unsigned CHILD_BASE_W = 16;
  localparam int unsigned RESULT_BASE_W = 19;
  localparam int unsigned MAX_CHILD_ARRAY = 64;

  // Lookup pipeline offsets, in cycles after the key is accepted. Each offset is the cycle in
  // which a lookup presents its request at that memory's wrapper port.
  localparam int unsigned OFS_ROOT = 1;
  localparam int unsigned OFS_PROBE = 3;
  localparam int unsigned OFS_LEVEL0 = OFS_ROOT + LAT_ROOT;
  localparam int unsigned LEVEL_CYCLES = LAT_NODE;
  // The best-match pointer is registered after the last level, because the result memory's
  // request fans out to more tile groups than any node memory's
  localparam int unsigned POINTER_CYCLES = 1;
  localparam int unsigned OFS_RESULT = OFS_LEVEL0 + LEVEL_CYCLES * LEVELS + POINTER_CYCLES;
  localparam int unsigned OFS_MERGE = OFS_RESULT + LAT_RESULT;
  localparam int unsigned MERGE_CYCLES = 2;
  localparam int unsigned LOOKUP_LATENCY = OFS_MERGE + MERGE_CYCLES;

  typedef struct packed {
    logic [INT_BITMAP_W-1:0]  int_bitmap;
    logic [EXT_BITMAP_W-1:0]  ext_bitmap;
    logic [CHILD_BASE_W-1:0]  child_base;
    logic [RESULT_BASE_W-1:0] result_base;
  } node_t;

  localparam int unsigned NODE_FIELDS_W = $bits(node_t);

  // Every row has a type bit above the node fields, set for a skip row
  localparam int unsigned ROW_TYPE_BIT = NODE_FIELDS_W;
  localparam int unsigned NODE_W = NODE_FIELDS_W + 1;

  // Level-7 rows add the /48 bitmap above the type bit
  localparam int unsigned SLASH48_LEVEL = 7;
  localparam int unsigned SLASH48_BITMAP_W = 64;

  typedef struct packed {
    logic [SLASH48_BITMAP_W-1:0] slash48_bitmap;
    logic                        skip;
    node_t                       node;
  } node7_t;

  localparam int unsigned NODE7_W = $bits(node7_t);

  // Node update ports carry level-7 rows, and other levels use the low NODE_W bits
  localparam int unsigned NODE_PORT_W = NODE7_W;

  function automatic int unsigned level_width(input int unsigned level);
    return (level == SLASH48_LEVEL) ? NODE7_W : NODE_W;
  endfunction

  // Skip row, in the node fields of a row with the type bit set. It stands for a chain of
  // levels nodes at levels k to k + levels - 1, each with no prefix and one child, and holds
  // their child indices, the first in the top six key bits and unused low bits zero. The
  // target is the one regular node at level k + levels, in a one-row block.
  localparam int unsigned SKIP_FIRST_LEVEL = 1;
  localparam int unsigned SKIP_MAX_LEVELS = 9;
  localparam int unsigned SKIP_LEVELS_W = 4;
  localparam int unsigned SKIP_KEY_W = STRIDE * SKIP_MAX_LEVELS;
  localparam int unsigned SKIP_RESERVED_W = NODE_FIELDS_W - SKIP_LEVELS_W - SKIP_KEY_W - CHILD_BASE_W;

  typedef struct packed {
    logic [SKIP_RESERVED_W-1:0] reserved;
    logic [SKIP_LEVELS_W-1:0]   levels;
    logic [SKIP_KEY_W-1:0]      key;
    logic [CHILD_BASE_W-1:0]    target;
  } skip_t;

  // A skip row at level k of m levels is valid only for 1 <= m and k + m <= LEVELS - 1, so its
  // target is a regular node at or above the last level. A walk ends at any other skip row.
  function automatic logic skip_levels_ok(input int unsigned level,
                                          input logic [SKIP_LEVELS_W-1:0] levels);
    return (levels != '0) && (level >= SKIP_FIRST_LEVEL) && (level + 32'(levels) < LEVELS);
  endfunction

  // Free-block tag in a node pool: a skip row of zero levels, which no walk follows
  localparam logic [SKIP_LEVELS_W-1:0] FREE_TAG_LEVELS = '0;

  // VRF root table, indexed by {family, vrf}
  localparam int unsigned ROOT_ROWS = 2048;
  localparam int unsigned ROOT_INDEX_W = 11;
  localparam int unsigned ROOT_PTR_W = 11;

  typedef struct packed {
    logic                  valid;
    logic [ROOT_PTR_W-1:0] ptr;
  } root_t;

  localparam int unsigned ROOT_W = $bits(root_t);

  // Node banks, rows per level
  localparam int unsigned NODE_ADDR_W = CHILD_BASE_W;
`ifdef FHD_REDUCED
  // Every node pool must still hold its delete reserve of 352 words
  localparam int unsigned LEVEL_ROWS[LEVELS] = '{
      512, 512, 512, 512, 512, 512, 512, 512, 512, 512, 512
  };
  localparam int unsigned RESULT_ROWS = 2048;
`else
  // Sized so that the capacity replay refuses nothing in the prefix-order load, the random-order
  // load and its churn, on three table seeds, with merging in the node pools
  localparam int unsigned LEVEL_ROWS[LEVELS] = '{
      2048, 6100, 11300, 27200, 30600, 15400, 13000, 9900, 1900, 3500, 2550
  };
  localparam int unsigned RESULT_ROWS = 350000;
`endif

  // Result bank
  localparam int unsigned RESULT_ADDR_W = RESULT_BASE_W;
  localparam int unsigned RESULT_W = NEXT_HOP_W;

  // Allocator pools: levels 0 to 10, then the result bank
  localparam int unsigned POOLS = LEVELS + 1;
  localparam int unsigned POOL_RESULT = LEVELS;
  localparam int unsigned POOL_FREE_W = 20;
  localparam int unsigned SIZE_CLASSES = 22;
  localparam int unsigned CLASS_W = 5;
  localparam int unsigned CLASS_SIZE[SIZE_CLASSES] = '{
      1, 2, 3, 4, 5, 6, 7, 8, 9, 11, 13, 16, 19, 23, 28, 35, 43, 53, 66, 82, 102, 127
  };

  // Host table
  localparam int unsigned HOST_WAYS = 2;
`ifdef FHD_REDUCED
  localparam int unsigned HOST_ROWS = 320;
`else
  localparam int unsigned HOST_ROWS = 10240;
`endif
  localparam int unsigned HOST_INDEX_W = 14;
  localparam int unsigned HOST_SLOTS = 2;

  typedef struct packed {
    logic                  valid;
    logic [VRF_W-1:0]      vrf;
    logic [ADDR_W-1:0]     addr;
    logic [NEXT_HOP_W-1:0] next_hop;
  } host_slot_t;

  localparam int unsigned HOST_SLOT_W = $bits(host_slot_t);
  localparam int unsigned HOST_ROW_W = HOST_SLOTS * HOST_SLOT_W;

  typedef host_slot_t [HOST_SLOTS-1:0] host_row_t;

  // Range checkers
`ifdef FHD_REDUCED
  localparam int unsigned RANGES = 8;
`else
  localparam int unsigned RANGES = 64;
`endif
  localparam int unsigned RANGE_INDEX_W = 6;
  localparam int unsigned RANGE_SELECT_W = $clog2(RANGES);

  typedef enum logic {
    RANGE_SPORT = 1'b0,
    RANGE_DPORT = 1'b1
  } range_field_e;

  typedef struct packed {
    range_field_e      field;
    logic [PORT_W-1:0] low;
    logic [PORT_W-1:0] high;
  } range_cfg_t;

  typedef struct packed {
    logic                     valid;
    logic [RANGE_INDEX_W-1:0] index;
  } range_ref_t;

  // ACL tuples and banks; bank b serves tuple b / 2, way b % 2
`ifdef FHD_FORMAL_MOVE
  // Smallest size at which an insert can be forced to move a rule, passed only by the move
  // proofs together with FHD_FORMAL
  localparam int unsigned ACL_TUPLES = 1;
  localparam int unsigned ACL_ROWS = 2;
`elsif FHD_FORMAL
  // Proof size set, passed only by the formal scripts together with FHD_REDUCED
  localparam int unsigned ACL_TUPLES = 2;
  localparam int unsigned ACL_ROWS = 10;
`elsif FHD_REDUCED
  localparam int unsigned ACL_TUPLES = 2;
  localparam int unsigned ACL_ROWS = 160;
`else
  localparam int unsigned ACL_TUPLES = 8;
  localparam int unsigned ACL_ROWS = 320;
`endif
  localparam int unsigned TUPLE_W = 3;
  localparam int unsigned ACL_WAYS = 2;
  localparam int unsigned ACL_BANKS = ACL_TUPLES * ACL_WAYS;
  localparam int unsigned ACL_INDEX_W = 9;
  localparam int unsigned ACL_SLOTS = 2;
  localparam int unsigned ACL_PAYLOAD_W = 182;
  localparam int unsigned ACL_CANDIDATES = ACL_BANKS * ACL_SLOTS;

  typedef struct packed {
    logic                     valid;
    family_e                  family;
    acl_key_t                 mask;
  } tuple_cfg_t;

  typedef struct packed {
    acl_key_t              key;
    range_ref_t            range0;
    range_ref_t            range1;
    logic [RULE_ID_W-1:0]  rule_id;
    logic [PRIO_W-1:0]     prio;
    logic [ACTION_W-1:0]   action;
  } acl_rule_t;

  localparam int unsigned ACL_RULE_W = $bits(acl_rule_t);

  typedef struct packed {
    logic                     valid;
    logic [ACL_PAYLOAD_W-1:0] payload;
  } acl_slot_t;

  localparam int unsigned ACL_SLOT_W = $bits(acl_slot_t);
  localparam int unsigned ACL_ROW_W = ACL_SLOTS * ACL_SLOT_W;

  typedef acl_slot_t [ACL_SLOTS-1:0] acl_row_t;

  // IPv4 slot payload
  typedef struct packed {
    logic [9:0]              reserved;
    logic [VRF_W-1:0]        vrf;
    logic [V4_ADDR_W-1:0]    src;
    logic [V4_ADDR_W-1:0]    dst;
    logic [PROTO_W-1:0]      proto;
    logic [PORT_W-1:0]       sport;
    logic [PORT_W-1:0]       dport;
    logic [DSCP_W-1:0]       dscp;
    range_ref_t              range0;
    range_ref_t              range1;
    logic [RULE_ID_W-1:0]    rule_id;
    logic [PRIO_W-1:0]       prio;
    logic [ACTION_W-1:0]     action;
  } acl_v4_payload_t;

  function automatic logic [ACL_PAYLOAD_W-1:0] pack_v4_rule(input acl_rule_t rule);
    acl_v4_payload_t payload;
    payload.reserved = '0;
    payload.vrf = rule.key.vrf;
    payload.src = rule.key.src[V4_ADDR_W-1:0];
    payload.dst = rule.key.dst[V4_ADDR_W-1:0];
    payload.proto = rule.key.proto;
    payload.sport = rule.key.sport;
    payload.dport = rule.key.dport;
    payload.dscp = rule.key.dscp;
    payload.range0 = rule.range0;
    payload.range1 = rule.range1;
    payload.rule_id = rule.rule_id;
    payload.prio = rule.prio;
    payload.action = rule.action;
    return payload;
  endfunction

  function automatic acl_rule_t unpack_v4_rule(input logic [ACL_PAYLOAD_W-1:0] bits);
    // The reserved payload bits are never decoded
    /* verilator lint_off UNUSEDSIGNAL */
    acl_v4_payload_t payload;
    /* verilator lint_on UNUSEDSIGNAL */
    acl_rule_t rule;
    payload = bits;
    rule.key.vrf = payload.vrf;
    rule.key.src = {{(ADDR_W - V4_ADDR_W) {1'b0}}, payload.src};
    rule.key.dst = {{(ADDR_W - V4_ADDR_W) {1'b0}}, payload.dst};
    rule.key.proto = payload.proto;
    rule.key.sport = payload.sport;
    rule.key.dport = payload.dport;
    rule.key.dscp = payload.dscp;
    rule.range0 = payload.range0;
    rule.range1 = payload.range1;
    rule.rule_id = payload.rule_id;
    rule.prio = payload.prio;
    rule.action = payload.action;
    return rule;
  endfunction

  // IPv6 rules fill one slot in each bank of the pair: high half in the odd tuple
  function automatic acl_rule_t unpack_v6_rule(input logic [ACL_PAYLOAD_W-1:0] high_half,
                                               input logic [ACL_PAYLOAD_W-1:0] low_half);
    return acl_rule_t'({high_half, low_half});
  endfunction

  // ACL stash
`ifdef FHD_FORMAL
  localparam int unsigned STASH_ENTRIES = 2;
`elsif FHD_REDUCED
  localparam int unsigned STASH_ENTRIES = 8;
`else
  localparam int unsigned STASH_ENTRIES = 64;
`endif
  localparam int unsigned STASH_INDEX_W = $clog2(STASH_ENTRIES);
  localparam int unsigned STASH_COUNT_W = $clog2(STASH_ENTRIES + 1);

  // Each entry keeps its own copy of its tuple's mask, written with the entry
  typedef struct packed {
    logic                                 valid;
    logic [TUPLE_W-1:0]                   tuple;
    logic [ACL_WAYS-1:0][ACL_INDEX_W-1:0] bucket;
    acl_key_t                             mask;
    acl_rule_t                            rule;
  } stash_entry_t;

  // H3 hashing
  localparam int unsigned HASH_W = 16;
  localparam int unsigned HOST_HASH_IN_W = VRF_W + ADDR_W;
  // A hash h selects row (h x 5) >> shift
  localparam int unsigned BUCKET_MULTIPLIER = 5;
`ifdef FHD_FORMAL_MOVE
  localparam int unsigned ACL_BUCKET_SHIFT = 18;
`elsif FHD_FORMAL
  localparam int unsigned ACL_BUCKET_SHIFT = 15;
`elsif FHD_REDUCED
  localparam int unsigned ACL_BUCKET_SHIFT = 11;
`else
  localparam int unsigned ACL_BUCKET_SHIFT = 10;
`endif
`ifdef FHD_REDUCED
  localparam int unsigned HOST_BUCKET_SHIFT = 10;
`else
  localparam int unsigned HOST_BUCKET_SHIFT = 5;
`endif

  // Commands
  typedef enum logic [7:0] {
    OP_NOP           = 8'h00,
    OP_ROUTE_INSERT  = 8'h01,
    OP_ROUTE_REPLACE = 8'h02,
    OP_ROUTE_DELETE  = 8'h03,
    OP_HOST_INSERT   = 8'h04,
    OP_HOST_REPLACE  = 8'h05,
    OP_HOST_DELETE   = 8'h06,
    OP_ACL_INSERT    = 8'h08,
    OP_ACL_DELETE    = 8'h09,
    OP_TUPLE_MASK    = 8'h0a,
    OP_RANGE_WRITE   = 8'h0b
  } opcode_e;

  typedef enum logic [3:0] {
    ST_OK         = 4'd0,
    ST_EXISTS     = 4'd1,
    ST_NOT_FOUND  = 4'd2,
    ST_NO_SPACE   = 4'd3,
    ST_TABLE_FULL = 4'd4,
    ST_BAD_OPCODE = 4'd5,
    ST_BAD_LENGTH = 4'd6,
    ST_BAD_TUPLE  = 4'd7,
    ST_TUPLE_BUSY = 4'd8,
    ST_BAD_ROW    = 4'd9
  } status_e;

  localparam int unsigned CMD_BEAT_W = 64;
  localparam int unsigned CMD_MAX_BEATS = 7;
  localparam int unsigned BEAT_COUNT_W = 3;
  localparam int unsigned INFO_W = 32;
  localparam int unsigned DETAIL_W = 16;
  localparam int unsigned CPL_QUEUE_DEPTH = 8;

  // Beats per opcode
  localparam int unsigned BEATS_NOP = 1;
  localparam int unsigned BEATS_ROUTE = 3;
  localparam int unsigned BEATS_HOST = 3;
  localparam int unsigned BEATS_ACL_INSERT = 7;
  localparam int unsigned BEATS_ACL_DELETE = 6;
  localparam int unsigned BEATS_TUPLE_MASK = 6;
  localparam int unsigned BEATS_RANGE = 1;

  // Decoded command, fields used per opcode
  typedef struct packed {
    opcode_e                   opcode;
    logic [TAG_W-1:0]          tag;
    logic [VRF_W-1:0]          vrf;
    family_e                   family;
    logic [PREFIX_LEN_W-1:0]   length;
    logic [NEXT_HOP_W-1:0]     next_hop;
    logic [ADDR_W-1:0]         addr;
    logic [TUPLE_W-1:0]        tuple;
    logic                      enable;
    acl_rule_t                 rule;
    acl_key_t                  mask;
    logic [RANGE_INDEX_W-1:0]  range_index;
    range_cfg_t                range;
  } cmd_t;

  typedef struct packed {
    logic [INFO_W-1:0] info;
    logic [11:0]       reserved;
    status_e           status;
    logic [TAG_W-1:0]  tag;
    opcode_e           opcode;
  } cpl_t;

  // Completion detail bits, info[31:16]
  localparam int unsigned DETAIL_STASH = 0;
  localparam int unsigned DETAIL_MOVES_LSB = 1;
  localparam int unsigned DETAIL_MOVES_W = 6;

  // Register map, byte addresses
  localparam int unsigned REG_ADDR_W = 12;
  localparam int unsigned REG_DATA_W = 32;
  localparam logic [REG_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_SCRATCH = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL = 12'h00c;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_SWEEP_ROW = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_STATUS = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h01c;
  localparam logic [REG_ADDR_W-1:0] REG_LOOKUP_LO = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_LOOKUP_HI = 12'h024;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_COUNT = 12'h028;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_ERRORS = 12'h02c;
  localparam logic [REG_ADDR_W-1:0] REG_ROUTES_V4 = 12'h030;
  localparam logic [REG_ADDR_W-1:0] REG_ROUTES_V6 = 12'h034;
  localparam logic [REG_ADDR_W-1:0] REG_HOST_ROUTES = 12'h038;
  localparam logic [REG_ADDR_W-1:0] REG_ACL_RULES = 12'h03c;
  localparam logic [REG_ADDR_W-1:0] REG_STASH_USED = 12'h040;
  localparam logic [REG_ADDR_W-1:0] REG_STASH_HIGH = 12'h044;
  localparam logic [REG_ADDR_W-1:0] REG_UPDATE_MAX = 12'h048;
  localparam logic [REG_ADDR_W-1:0] REG_POOL_FREE = 12'h100;

  localparam logic [REG_DATA_W-1:0] ID_VALUE = 32'h4648_4442;
  localparam logic [REG_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // Interrupt causes
  localparam int unsigned IRQ_CAUSES = 3;
  localparam int unsigned IRQ_CMD_ERROR = 0;
  localparam int unsigned IRQ_SWEEP_DONE = 1;
  localparam int unsigned IRQ_STASH_SPILL = 2;

  // Lookup result at the port
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic                  route_hit;
    logic                  host_hit;
    logic [NEXT_HOP_W-1:0] next_hop;
    logic                  acl_hit;
    logic [ACTION_W-1:0]   acl_action;
    logic [RULE_ID_W-1:0]  acl_rule;
  } result_t;

  // Reset sweep covers the deepest swept memory
  localparam int unsigned SWEEP_ROWS = (HOST_ROWS > ROOT_ROWS) ? HOST_ROWS : ROOT_ROWS;
  localparam int unsigned SWEEP_ROW_W = HOST_INDEX_W;

endpackage

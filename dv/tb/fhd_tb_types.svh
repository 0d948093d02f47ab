// Testbench types and constants

// Port widths
localparam int TagBits = 8;
localparam int VrfBits = 10;
localparam int AddrBits = 128;
localparam int NextHopBits = 20;
localparam int ActionBits = 8;
localparam int RuleIdBits = 14;
localparam int BeatBits = 64;

// Timing and sizes
localparam int LookupLatency = 44;
localparam int ReadyPeriod = 6;
`ifdef FHD_REDUCED
// Reduced-size build: the sweep covers the 2,048-row root table
localparam int SweepRows = 2048;
localparam int TupleCount = 2;
localparam int RangeCount = 8;
`else
localparam int SweepRows = 10240;
localparam int TupleCount = 8;
localparam int RangeCount = 64;
`endif
localparam int MaxLenV4 = 32;
localparam int MaxLenV6 = 66;
localparam int PoolCount = 12;

// Opcodes
localparam bit [7:0] OpNop = 8'h00;
localparam bit [7:0] OpRouteInsert = 8'h01;
localparam bit [7:0] OpRouteReplace = 8'h02;
localparam bit [7:0] OpRouteDelete = 8'h03;
localparam bit [7:0] OpHostInsert = 8'h04;
localparam bit [7:0] OpHostReplace = 8'h05;
localparam bit [7:0] OpHostDelete = 8'h06;
localparam bit [7:0] OpAclInsert = 8'h08;
localparam bit [7:0] OpAclDelete = 8'h09;
localparam bit [7:0] OpTupleMask = 8'h0A;
localparam bit [7:0] OpRangeWrite = 8'h0B;

// Completion status
typedef enum int {
  StatusOk = 0,
  StatusExists = 1,
  StatusNotFound = 2,
  StatusNoSpace = 3,
  StatusTableFull = 4,
  StatusBadOpcode = 5,
  StatusBadLength = 6,
  StatusBadTuple = 7,
  StatusTupleBusy = 8,
  StatusBadRow = 9
} status_e;

localparam int StatusAny = -1;

// Register map
localparam bit [11:0] RegId = 12'h000;
localparam bit [11:0] RegVersion = 12'h004;
localparam bit [11:0] RegScratch = 12'h008;
localparam bit [11:0] RegCtrl = 12'h00C;
localparam bit [11:0] RegStatus = 12'h010;
localparam bit [11:0] RegSweepRow = 12'h014;
localparam bit [11:0] RegIrqStatus = 12'h018;
localparam bit [11:0] RegIrqEnable = 12'h01C;
localparam bit [11:0] RegLookupLo = 12'h020;
localparam bit [11:0] RegLookupHi = 12'h024;
localparam bit [11:0] RegCmdCount = 12'h028;
localparam bit [11:0] RegCmdErrors = 12'h02C;
localparam bit [11:0] RegRoutesV4 = 12'h030;
localparam bit [11:0] RegRoutesV6 = 12'h034;
localparam bit [11:0] RegHostRoutes = 12'h038;
localparam bit [11:0] RegAclRules = 12'h03C;
localparam bit [11:0] RegStashUsed = 12'h040;
localparam bit [11:0] RegStashHigh = 12'h044;
localparam bit [11:0] RegUpdateMax = 12'h048;
localparam bit [11:0] RegPoolFree = 12'h100;

localparam bit [31:0] IdValue = 32'h4648_4442;
localparam bit [31:0] VersionValue = 32'h0001_0000;

// Interrupt causes
localparam int IrqError = 0;
localparam int IrqSweep = 1;
localparam int IrqStash = 2;

// Free words per pool right after reset: size less the delete reserve
`ifdef FHD_REDUCED
// Reduced-size build: 512 words per node pool less 352 of reserve, 2,048 results less 663
localparam int PoolResetFree[PoolCount] = '{
    512, 160, 160, 160, 160, 160, 160, 160, 160, 160, 160, 1385
};
`else
localparam int PoolResetFree[PoolCount] = '{
    2048, 5748, 10948, 26848, 30248, 15048, 12648, 9548, 1548, 3148, 2198, 349337
};
`endif


// Lookup key
typedef struct {
  bit [7:0]   tag;
  bit [9:0]   vrf;
  bit         v6;
  bit [127:0] src;
  bit [127:0] dst;
  bit [7:0]   proto;
  bit [15:0]  sport;
  bit [15:0]  dport;
  bit [5:0]   dscp;
} key_item;

// Lookup result
typedef struct {
  bit [7:0]  tag;
  bit        route_hit;
  bit        host_hit;
  bit [19:0] next_hop;
  bit        acl_hit;
  bit [7:0]  action;
  bit [13:0] rule_id;
} result_item;

// Tuple mask, a 1 bit compares the key bit
typedef struct {
  bit [9:0]   vrf;
  bit [127:0] src;
  bit [127:0] dst;
  bit [7:0]   proto;
  bit [15:0]  sport;
  bit [15:0]  dport;
  bit [5:0]   dscp;
} acl_mask;

// ACL rule as carried by ACL_INSERT and ACL_DELETE
typedef struct {
  int         tuple;
  bit         v6;
  bit [9:0]   vrf;
  bit [127:0] src;
  bit [127:0] dst;
  bit [7:0]   proto;
  bit [15:0]  sport;
  bit [15:0]  dport;
  bit [5:0]   dscp;
  bit         range0_used;
  bit [5:0]   range0_index;
  bit         range1_used;
  bit [5:0]   range1_index;
  bit [13:0]  rule_id;
  bit [15:0]  rule_priority;
  bit [7:0]   action;
} acl_rule;

// Decoded completion
typedef struct {
  bit [7:0]  opcode;
  bit [7:0]  tag;
  bit [3:0]  status;
  bit [15:0] cycles;
  bit        stash;
  bit [5:0]  moves;
  bit [63:0] raw;
} completion_item;

typedef bit [63:0] beat_queue[$];

function automatic string status_name(int status);
  case (status)
    StatusOk: return "OK";
    StatusExists: return "EXISTS";
    StatusNotFound: return "NOT_FOUND";
    StatusNoSpace: return "NO_SPACE";
    StatusTableFull: return "TABLE_FULL";
    StatusBadOpcode: return "BAD_OPCODE";
    StatusBadLength: return "BAD_LENGTH";
    StatusBadTuple: return "BAD_TUPLE";
    StatusTupleBusy: return "TUPLE_BUSY";
    StatusBadRow: return "BAD_ROW";
    StatusAny: return "ANY";
    default: return $sformatf("STATUS_%0d", status);
  endcase
endfunction

function automatic string opcode_name(bit [7:0] opcode);
  case (opcode)
    OpNop: return "NOP";
    OpRouteInsert: return "ROUTE_INSERT";
    OpRouteReplace: return "ROUTE_REPLACE";
    OpRouteDelete: return "ROUTE_DELETE";
    OpHostInsert: return "HOST_INSERT";
    OpHostReplace: return "HOST_REPLACE";
    OpHostDelete: return "HOST_DELETE";
    OpAclInsert: return "ACL_INSERT";
    OpAclDelete: return "ACL_DELETE";
    OpTupleMask: return "TUPLE_MASK";
    OpRangeWrite: return "RANGE_WRITE";
    default: return $sformatf("OP_%02h", opcode);
  endcase
endfunction

// Beats per opcode, 0 for an unknown opcode
function automatic int opcode_beats(bit [7:0] opcode);
  case (opcode)
    OpNop, OpRangeWrite: return 1;
    OpRouteInsert, OpRouteReplace, OpRouteDelete: return 3;
    OpHostInsert, OpHostReplace, OpHostDelete: return 3;
    OpAclInsert: return 7;
    OpAclDelete, OpTupleMask: return 6;
    default: return 0;
  endcase
endfunction

function automatic string key_string(key_item k);
  if (k.v6)
    return $sformatf(
        "tag %02h vrf %0d v6 src %032h dst %032h proto %0d sport %0d dport %0d dscp %0d",
        k.tag,
        k.vrf,
        k.src,
        k.dst,
        k.proto,
        k.sport,
        k.dport,
        k.dscp
    );
  return $sformatf(
      "tag %02h vrf %0d v4 src %08h dst %08h proto %0d sport %0d dport %0d dscp %0d",
      k.tag,
      k.vrf,
      k.src[31:0],
      k.dst[31:0],
      k.proto,
      k.sport,
      k.dport,
      k.dscp
  );
endfunction

function automatic string result_string(result_item r);
  return $sformatf(
      "tag %02h route_hit %0d host_hit %0d next_hop %0d acl_hit %0d action %0d rule %0d",
      r.tag,
      r.route_hit,
      r.host_hit,
      r.next_hop,
      r.acl_hit,
      r.action,
      r.rule_id
  );
endfunction

function automatic string rule_string(acl_rule r);
  return $sformatf(
      "tuple %0d %s vrf %0d src %0h dst %0h proto %0d sport %0d dport %0d dscp %0d ranges %0d:%0d %0d:%0d id %0d priority %0d action %0d",
      r.tuple,
      r.v6 ? "v6" : "v4",
      r.vrf,
      r.src,
      r.dst,
      r.proto,
      r.sport,
      r.dport,
      r.dscp,
      r.range0_used,
      r.range0_index,
      r.range1_used,
      r.range1_index,
      r.rule_id,
      r.rule_priority,
      r.action
  );
endfunction

function automatic string beats_string(beat_queue beats);
  string text = "";
  foreach (beats[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%016h", beats[i])};
  return text;
endfunction

// Command packet decode

module fhd_ctl_decode
  import fhd_pkg::*;
#(
    localparam int unsigned FILL_W = BEAT_COUNT_W + 1
) (
    input  logic    [CMD_MAX_BEATS-1:0][CMD_BEAT_W-1:0] beats,
    input  logic    [       FILL_W-1:0]                 count,
    output cmd_t                                        cmd,
    output status_e                                     status,
    output logic                                        to_route,
    output logic                                        to_acl
);

  // Beat 0 layouts
  typedef struct packed {
    logic [3:0]              reserved_high;
    logic [NEXT_HOP_W-1:0]   next_hop;
    logic [PREFIX_LEN_W-1:0] length;
    logic [4:0]              reserved_low;
    family_e                 family;
    logic [VRF_W-1:0]        vrf;
    logic [TAG_W-1:0]        tag;
    logic [7:0]              opcode;
  } route_head_t;

  typedef struct packed {
    logic [3:0]            reserved_high;
    logic [NEXT_HOP_W-1:0] next_hop;
    logic [13:0]           reserved_low;
    logic [VRF_W-1:0]      vrf;
    logic [TAG_W-1:0]      tag;
    logic [7:0]            opcode;
  } host_head_t;

  typedef struct packed {
    logic [5:0]         reserved;
    family_e            family;
    range_ref_t         range1;
    range_ref_t         range0;
    logic [DSCP_W-1:0]  dscp;
    logic [PROTO_W-1:0] proto;
    logic [VRF_W-1:0]   vrf;
    logic [TUPLE_W-1:0] tuple;
    logic [TAG_W-1:0]   tag;
    logic [7:0]         opcode;
  } acl_head_t;

  typedef struct packed {
    logic [18:0]        reserved;
    logic [DSCP_W-1:0]  dscp;
    logic [PROTO_W-1:0] proto;
    logic [VRF_W-1:0]   vrf;
    family_e            family;
    logic               enable;
    logic [TUPLE_W-1:0] tuple;
    logic [TAG_W-1:0]   tag;
    logic [7:0]         opcode;
  } mask_head_t;

  typedef struct packed {
    logic [PORT_W-1:0]        high;
    logic [PORT_W-1:0]        low;
    logic [6:0]               reserved_high;
    range_field_e             field;
    logic [1:0]               reserved_low;
    logic [RANGE_INDEX_W-1:0] index;
    logic [TAG_W-1:0]         tag;
    logic [7:0]               opcode;
  } range_head_t;

  // Later beats
  typedef struct packed {
    logic [31:0]       reserved;
    logic [PORT_W-1:0] dport;
    logic [PORT_W-1:0] sport;
  } ports_beat_t;

  typedef struct packed {
    logic [23:0]          reserved_high;
    logic [ACTION_W-1:0]  action;
    logic [PRIO_W-1:0]    prio;
    logic [1:0]           reserved_low;
    logic [RULE_ID_W-1:0] rule_id;
  } verdict_beat_t;

  localparam logic [ADDR_W-1:0] V4_ADDR_MASK = ADDR_W'({V4_ADDR_W{1'b1}});

  // Reserved fields of the beat views are ignored by design
  /* verilator lint_off UNUSEDSIGNAL */
  route_head_t                route_head;
  host_head_t                 host_head;
  acl_head_t                  acl_head;
  mask_head_t                 mask_head;
  range_head_t                range_head;
  ports_beat_t                ports_beat;
  verdict_beat_t              verdict_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  opcode_e                    opcode;
  logic          [ADDR_W-1:0] addr;
  logic          [ADDR_W-1:0] src;
  logic          [ADDR_W-1:0] dst;
  logic          [ADDR_W-1:0] route_addr_mask;
  logic          [ADDR_W-1:0] acl_addr_mask;
  logic          [ADDR_W-1:0] tuple_addr_mask;
  logic                       known;
  logic                       route_op;
  logic          [FILL_W-1:0] expected;
  logic                       length_ok;

  // View the beats
  assign route_head      = route_head_t'(beats[0]);
  assign host_head       = host_head_t'(beats[0]);
  assign acl_head        = acl_head_t'(beats[0]);
  assign mask_head       = mask_head_t'(beats[0]);
  assign range_head      = range_head_t'(beats[0]);
  assign ports_beat      = ports_beat_t'(beats[1]);
  assign verdict_beat    = verdict_beat_t'(beats[6]);
  assign opcode          = opcode_e'(beats[0][7:0]);
  assign addr            = {beats[1], beats[2]};
  assign src             = {beats[2], beats[3]};
  assign dst             = {beats[4], beats[5]};

  // Drop the upper address bits of IPv4 commands
  assign route_addr_mask = (route_head.family == FAMILY_V4) ? V4_ADDR_MASK : '1;
  assign acl_addr_mask   = (acl_head.family == FAMILY_V4) ? V4_ADDR_MASK : '1;
  assign tuple_addr_mask = (mask_head.family == FAMILY_V4) ? V4_ADDR_MASK : '1;

  // Store an unused range reference with index 0, so that it is not part of the rule identity
  function automatic range_ref_t normal_range(input range_ref_t reference);
    normal_range = reference;
    if (!reference.valid) begin
      normal_range.index = '0;
    end
  endfunction

  // Look up the packet length of the opcode
  always_comb begin
    known    = 1'b1;
    route_op = 1'b0;
    expected = FILL_W'(BEATS_NOP);
    case (opcode)
      OP_NOP: expected = FILL_W'(BEATS_NOP);
      OP_ROUTE_INSERT, OP_ROUTE_REPLACE, OP_ROUTE_DELETE: begin
        route_op = 1'b1;
        expected = FILL_W'(BEATS_ROUTE);
      end
      OP_HOST_INSERT, OP_HOST_REPLACE, OP_HOST_DELETE: expected = FILL_W'(BEATS_HOST);
      OP_ACL_INSERT: expected = FILL_W'(BEATS_ACL_INSERT);
      OP_ACL_DELETE: expected = FILL_W'(BEATS_ACL_DELETE);
      OP_TUPLE_MASK: expected = FILL_W'(BEATS_TUPLE_MASK);
      OP_RANGE_WRITE: expected = FILL_W'(BEATS_RANGE);
      default: known = 1'b0;
    endcase
  end

  // Check beat count and route prefix length
  always_comb begin
    length_ok = (count == expected);
    if (route_op) begin
      if (route_head.family == FAMILY_V4) begin
        length_ok = length_ok && (route_head.length <= PREFIX_LEN_W'(MAX_V4_LENGTH));
      end else begin
        length_ok = length_ok && (route_head.length <= PREFIX_LEN_W'(MAX_V6_LENGTH));
      end
    end
  end

  // Pick the status and the engine
  always_comb begin
    status   = ST_OK;
    to_route = 1'b0;
    to_acl   = 1'b0;
    if (!known) begin
      status = ST_BAD_OPCODE;
    end else if (!length_ok) begin
      status = ST_BAD_LENGTH;
    end else if (route_op) begin
      to_route = 1'b1;
    end else if (opcode != OP_NOP) begin
      to_acl = 1'b1;
    end
  end

  // Fill the fields each opcode uses
  always_comb begin
    cmd        = '0;
    cmd.opcode = opcode;
    cmd.tag    = beats[0][15:8];
    case (opcode)
      OP_ROUTE_INSERT, OP_ROUTE_REPLACE, OP_ROUTE_DELETE: begin
        cmd.vrf      = route_head.vrf;
        cmd.family   = route_head.family;
        cmd.length   = route_head.length;
        cmd.next_hop = route_head.next_hop;
        cmd.addr     = addr & route_addr_mask;
      end
      OP_HOST_INSERT, OP_HOST_REPLACE, OP_HOST_DELETE: begin
        cmd.vrf      = host_head.vrf;
        cmd.family   = FAMILY_V6;
        cmd.length   = PREFIX_LEN_W'(ADDR_W);
        cmd.next_hop = host_head.next_hop;
        cmd.addr     = addr;
      end
      OP_ACL_INSERT, OP_ACL_DELETE: begin
        cmd.vrf            = acl_head.vrf;
        cmd.family         = acl_head.family;
        cmd.tuple          = acl_head.tuple;
        cmd.rule.key.vrf   = acl_head.vrf;
        cmd.rule.key.src   = src & acl_addr_mask;
        cmd.rule.key.dst   = dst & acl_addr_mask;
        cmd.rule.key.proto = acl_head.proto;
        cmd.rule.key.sport = ports_beat.sport;
        cmd.rule.key.dport = ports_beat.dport;
        cmd.rule.key.dscp  = acl_head.dscp;
        cmd.rule.range0    = normal_range(acl_head.range0);
        cmd.rule.range1    = normal_range(acl_head.range1);
        if (opcode == OP_ACL_INSERT) begin
          cmd.rule.rule_id = verdict_beat.rule_id;
          cmd.rule.prio    = verdict_beat.prio;
          cmd.rule.action  = verdict_beat.action;
        end
      end
      OP_TUPLE_MASK: begin
        cmd.family     = mask_head.family;
        cmd.tuple      = mask_head.tuple;
        cmd.enable     = mask_head.enable;
        cmd.mask.vrf   = mask_head.vrf;
        cmd.mask.src   = src & tuple_addr_mask;
        cmd.mask.dst   = dst & tuple_addr_mask;
        cmd.mask.proto = mask_head.proto;
        cmd.mask.sport = ports_beat.sport;
        cmd.mask.dport = ports_beat.dport;
        cmd.mask.dscp  = mask_head.dscp;
      end
      OP_RANGE_WRITE: begin
        cmd.range_index = range_head.index;
        cmd.range.field = range_head.field;
        cmd.range.low   = range_head.low;
        cmd.range.high  = range_head.high;
      end
      OP_NOP:  ;
      default: ;
    endcase
  end

endmodule

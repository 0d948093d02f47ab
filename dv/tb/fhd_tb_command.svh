// Command packets

class fhd_command;
  beat_queue beats;
  int expected_status = StatusAny;
  int index;

  // Decoded fields
  bit [7:0] opcode;
  bit [7:0] tag;
  bit [9:0] vrf;
  bit v6;
  int prefix_length;
  bit [19:0] next_hop;
  bit [127:0] addr;
  acl_rule rule;
  int tuple;
  bit enable;
  acl_mask mask;
  int range_index;
  bit range_dport;
  bit [15:0] range_low;
  bit [15:0] range_high;

  // Build a route command
  static function fhd_command route(bit [7:0] opcode, bit [7:0] tag, int vrf, bit v6,
                                    bit [127:0] addr, int length, int next_hop);
    fhd_command c = new();
    bit [63:0] beat0 = '0;
    beat0[7:0] = opcode;
    beat0[15:8] = tag;
    beat0[25:16] = 10'(vrf);
    beat0[26] = v6;
    beat0[39:32] = 8'(length);
    beat0[59:40] = 20'(next_hop);
    c.beats = '{beat0, addr[127:64], addr[63:0]};
    c.decode();
    return c;
  endfunction

  // Build a host route command
  static function fhd_command host(bit [7:0] opcode, bit [7:0] tag, int vrf, bit [127:0] addr,
                                   int next_hop);
    fhd_command c = new();
    bit [63:0] beat0 = '0;
    beat0[7:0] = opcode;
    beat0[15:8] = tag;
    beat0[25:16] = 10'(vrf);
    beat0[59:40] = 20'(next_hop);
    c.beats = '{beat0, addr[127:64], addr[63:0]};
    c.decode();
    return c;
  endfunction

  // Build ACL_INSERT or ACL_DELETE
  static function fhd_command acl(bit [7:0] opcode, bit [7:0] tag, acl_rule r);
    fhd_command c = new();
    bit [63:0] beat0 = '0;
    bit [63:0] beat1 = '0;
    bit [63:0] beat6 = '0;
    beat0[7:0] = opcode;
    beat0[15:8] = tag;
    beat0[18:16] = 3'(r.tuple);
    beat0[28:19] = r.vrf;
    beat0[36:29] = r.proto;
    beat0[42:37] = r.dscp;
    beat0[49:43] = {r.range0_used, r.range0_index};
    beat0[56:50] = {r.range1_used, r.range1_index};
    beat0[57] = r.v6;
    beat1[15:0] = r.sport;
    beat1[31:16] = r.dport;
    beat6[13:0] = r.rule_id;
    beat6[31:16] = r.rule_priority;
    beat6[39:32] = r.action;
    c.beats = '{beat0, beat1, r.src[127:64], r.src[63:0], r.dst[127:64], r.dst[63:0]};
    if (opcode == OpAclInsert) c.beats.push_back(beat6);
    c.decode();
    return c;
  endfunction

  // Build TUPLE_MASK
  static function fhd_command tuple_mask(bit [7:0] tag, int tuple, bit enable, bit v6, acl_mask m);
    fhd_command c = new();
    bit [63:0] beat0 = '0;
    bit [63:0] beat1 = '0;
    beat0[7:0] = OpTupleMask;
    beat0[15:8] = tag;
    beat0[18:16] = 3'(tuple);
    beat0[19] = enable;
    beat0[20] = v6;
    beat0[30:21] = m.vrf;
    beat0[38:31] = m.proto;
    beat0[44:39] = m.dscp;
    beat1[15:0] = m.sport;
    beat1[31:16] = m.dport;
    c.beats = '{beat0, beat1, m.src[127:64], m.src[63:0], m.dst[127:64], m.dst[63:0]};
    c.decode();
    return c;
  endfunction

  // Build RANGE_WRITE
  static function fhd_command range_write(bit [7:0] tag, int index, bit dport, int low, int high);
    fhd_command c = new();
    bit [63:0] beat0 = '0;
    beat0[7:0] = OpRangeWrite;
    beat0[15:8] = tag;
    beat0[21:16] = 6'(index);
    beat0[24] = dport;
    beat0[47:32] = 16'(low);
    beat0[63:48] = 16'(high);
    c.beats = '{beat0};
    c.decode();
    return c;
  endfunction

  static function fhd_command nop(bit [7:0] tag);
    fhd_command c = new();
    bit [63:0] beat0 = '0;
    beat0[15:8] = tag;
    c.beats = '{beat0};
    c.decode();
    return c;
  endfunction

  static function fhd_command raw(beat_queue beats);
    fhd_command c = new();
    c.beats = beats;
    c.decode();
    return c;
  endfunction

  // Decode the fields the way the block reads them
  function void decode();
    bit [63:0] beat0;
    if (beats.size() == 0) return;
    beat0 = beats[0];
    opcode = beat0[7:0];
    tag = beat0[15:8];
    if (!well_formed()) return;
    case (opcode)
      OpRouteInsert, OpRouteReplace, OpRouteDelete: begin
        vrf = beat0[25:16];
        v6 = beat0[26];
        prefix_length = int'(beat0[39:32]);
        next_hop = beat0[59:40];
        addr = {beats[1], beats[2]};
      end
      OpHostInsert, OpHostReplace, OpHostDelete: begin
        vrf = beat0[25:16];
        v6 = 1'b1;
        next_hop = beat0[59:40];
        addr = {beats[1], beats[2]};
      end
      OpAclInsert, OpAclDelete: begin
        rule.tuple = int'(beat0[18:16]);
        rule.vrf = beat0[28:19];
        rule.proto = beat0[36:29];
        rule.dscp = beat0[42:37];
        {rule.range0_used, rule.range0_index} = beat0[49:43];
        {rule.range1_used, rule.range1_index} = beat0[56:50];
        rule.v6 = beat0[57];
        rule.sport = beats[1][15:0];
        rule.dport = beats[1][31:16];
        rule.src = {beats[2], beats[3]};
        rule.dst = {beats[4], beats[5]};
        if (opcode == OpAclInsert) begin
          rule.rule_id = beats[6][13:0];
          rule.rule_priority = beats[6][31:16];
          rule.action = beats[6][39:32];
        end
        tuple = rule.tuple;
      end
      OpTupleMask: begin
        tuple = int'(beat0[18:16]);
        enable = beat0[19];
        v6 = beat0[20];
        mask.vrf = beat0[30:21];
        mask.proto = beat0[38:31];
        mask.dscp = beat0[44:39];
        mask.sport = beats[1][15:0];
        mask.dport = beats[1][31:16];
        mask.src = {beats[2], beats[3]};
        mask.dst = {beats[4], beats[5]};
      end
      OpRangeWrite: begin
        range_index = int'(beat0[21:16]);
        range_dport = beat0[24];
        range_low   = beat0[47:32];
        range_high  = beat0[63:48];
      end
      default: ;
    endcase
  endfunction

  function bit known_opcode();
    return opcode_beats(opcode) != 0;
  endfunction

  function bit well_formed();
    return known_opcode() && beats.size() == opcode_beats(opcode);
  endfunction

  function bit is_route();
    return opcode inside {OpRouteInsert, OpRouteReplace, OpRouteDelete};
  endfunction

  function string describe();
    string text;
    text = $sformatf("#%0d %s tag %02h", index, opcode_name(opcode), tag);
    if (!well_formed()) return {text, " beats ", beats_string(beats)};
    case (opcode)
      OpRouteInsert, OpRouteReplace, OpRouteDelete:
      text = {
        text,
        $sformatf(
            " vrf %0d %s %0h/%0d next_hop %0d",
            vrf,
            v6 ? "v6" : "v4",
            v6 ? addr : {96'h0, addr[31:0]},
            prefix_length,
            next_hop
        )
      };
      OpHostInsert, OpHostReplace, OpHostDelete:
      text = {text, $sformatf(" vrf %0d %032h next_hop %0d", vrf, addr, next_hop)};
      OpAclInsert, OpAclDelete: text = {text, " ", rule_string(rule)};
      OpTupleMask:
      text = {text, $sformatf(" tuple %0d enable %0d %s", tuple, enable, v6 ? "v6" : "v4")};
      OpRangeWrite:
      text = {
        text,
        $sformatf(
            " index %0d %s low %0d high %0d",
            range_index,
            range_dport ? "dport" : "sport",
            range_low,
            range_high
        )
      };
      default: ;
    endcase
    return text;
  endfunction
endclass

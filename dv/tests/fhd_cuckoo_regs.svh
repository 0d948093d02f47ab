// Register header against the block

`ifdef FHD_REGS_DPI
import "DPI-C" function int fhd_dpi_register_count();
import "DPI-C" function int unsigned fhd_dpi_register_address(int index);
import "DPI-C" function string fhd_dpi_register_name(int index);
import "DPI-C" function int unsigned fhd_dpi_pool_free_address(int pool);
import "DPI-C" function int fhd_dpi_pools();
import "DPI-C" function int unsigned fhd_dpi_id_value();
import "DPI-C" function int unsigned fhd_dpi_version_value();
import "DPI-C" function int unsigned fhd_dpi_sweep_rows();
import "DPI-C" function int unsigned fhd_dpi_lookup_latency();
import "DPI-C" function int unsigned fhd_dpi_ctrl_clear();
import "DPI-C" function int unsigned fhd_dpi_status_bits(int index);
import "DPI-C" function int unsigned fhd_dpi_irq_bits(int index);
import "DPI-C" function int fhd_dpi_opcode_count();
import "DPI-C" function int unsigned fhd_dpi_opcode(int index);
import "DPI-C" function int unsigned fhd_dpi_opcode_beats(int index);
import "DPI-C" function int fhd_dpi_status_count();
import "DPI-C" function int unsigned fhd_dpi_status(int index);
import "DPI-C" function int fhd_dpi_field_count();
import "DPI-C" function longint unsigned fhd_dpi_field_mask(int index);
import "DPI-C" function longint unsigned fhd_dpi_route_beat0(
  int unsigned opcode,
  int unsigned tag,
  int unsigned vrf,
  int unsigned family,
  int unsigned length,
  int unsigned next_hop
);
import "DPI-C" function longint unsigned fhd_dpi_acl_beat0(
  int unsigned opcode,
  int unsigned tag,
  int unsigned tuple,
  int unsigned vrf,
  int unsigned proto,
  int unsigned dscp,
  int unsigned range0_used,
  int unsigned range0_index,
  int unsigned range1_used,
  int unsigned range1_index,
  int unsigned family
);
import "DPI-C" function longint unsigned fhd_dpi_ports_beat(
  int unsigned sport,
  int unsigned dport
);
import "DPI-C" function longint unsigned fhd_dpi_acl_beat6(
  int unsigned rule_id,
  int unsigned rule_priority,
  int unsigned action
);
import "DPI-C" function longint unsigned fhd_dpi_mask_beat0(
  int unsigned tag,
  int unsigned tuple,
  int unsigned enable,
  int unsigned family,
  int unsigned vrf,
  int unsigned proto,
  int unsigned dscp
);
import "DPI-C" function longint unsigned fhd_dpi_range_beat0(
  int unsigned tag,
  int unsigned index,
  int unsigned field,
  int unsigned low,
  int unsigned high
);
import "DPI-C" function longint unsigned fhd_dpi_nop_beat0(int unsigned tag);
import "DPI-C" function int unsigned fhd_dpi_cpl_opcode(longint unsigned word);
import "DPI-C" function int unsigned fhd_dpi_cpl_tag(longint unsigned word);
import "DPI-C" function int unsigned fhd_dpi_cpl_status(longint unsigned word);
import "DPI-C" function int unsigned fhd_dpi_cpl_cycles(longint unsigned word);
import "DPI-C" function int unsigned fhd_dpi_cpl_stash(longint unsigned word);
import "DPI-C" function int unsigned fhd_dpi_cpl_moves(longint unsigned word);
`endif

class fhd_test_regs_header extends fhd_cuckoo_base;
  string names[$];
  bit [7:0] tags[$];
  int wanted[$];

  function new(string name = "regs_header");
    super.new(name);
  endfunction

`ifdef FHD_REGS_DPI
  // Compare header constants
  task check_tables();
    string spec_names[19] = '{
        "ID",
        "VERSION",
        "SCRATCH",
        "CTRL",
        "STATUS",
        "SWEEP_ROW",
        "IRQ_STATUS",
        "IRQ_ENABLE",
        "LOOKUP_LO",
        "LOOKUP_HI",
        "CMD_COUNT",
        "CMD_ERRORS",
        "ROUTES_V4",
        "ROUTES_V6",
        "HOST_ROUTES",
        "ACL_RULES",
        "STASH_USED",
        "STASH_HIGH",
        "UPDATE_MAX"
    };
    int spec_opcodes[11] = '{0, 1, 2, 3, 4, 5, 6, 8, 9, 10, 11};
    int spec_beats[11] = '{1, 3, 3, 3, 3, 3, 3, 7, 6, 6, 1};
    bit [63:0] spec_fields[28];
    int spec_field_lsb[28] = '{
        0,
        8,
        16,
        26,
        32,
        40,
        16,
        19,
        29,
        37,
        43,
        50,
        57,
        0,
        16,
        0,
        16,
        32,
        16,
        19,
        20,
        21,
        31,
        39,
        16,
        24,
        32,
        48
    };
    int spec_field_width[28] = '{
        8,
        8,
        10,
        1,
        8,
        20,
        3,
        10,
        8,
        6,
        7,
        7,
        1,
        16,
        16,
        14,
        16,
        8,
        3,
        1,
        1,
        10,
        8,
        6,
        6,
        1,
        16,
        16
    };

    check(fhd_dpi_register_count() == 19, $sformatf(
          "header lists %0d registers", fhd_dpi_register_count()));
    for (int i = 0; i < fhd_dpi_register_count() && i < 19; i++)
      check(fhd_dpi_register_address(i) == 4 * i && fhd_dpi_register_name(i) == spec_names[i],
            $sformatf(
            "header %s at %03h, specification %s at %03h",
            fhd_dpi_register_name(
                i
            ),
            fhd_dpi_register_address(
                i
            ),
            spec_names[i],
            4 * i
            ));
    check(fhd_dpi_pools() == 12, $sformatf("header has %0d pools", fhd_dpi_pools()));
    for (int p = 0; p < 12; p++)
      check(fhd_dpi_pool_free_address(p) == 'h100 + 4 * p, $sformatf(
            "header POOL_FREE[%0d] at %03h", p, fhd_dpi_pool_free_address(p)));
    check(fhd_dpi_id_value() == 32'h4648_4442 && fhd_dpi_version_value() == 32'h0001_0000,
          $sformatf("header ID %08h VERSION %08h", fhd_dpi_id_value(), fhd_dpi_version_value()));
    check(fhd_dpi_sweep_rows() == 10240 && fhd_dpi_ctrl_clear() == 1,
          "header sweep rows or CTRL bit");
    check(fhd_dpi_lookup_latency() == LookupLatency, $sformatf(
          "header lookup latency %0d, specified %0d", fhd_dpi_lookup_latency(), LookupLatency));
    for (int i = 0; i < 3; i++)
      check(fhd_dpi_status_bits(i) == 1 << i && fhd_dpi_irq_bits(i) == 1 << i, $sformatf(
            "header STATUS or IRQ bit %0d", i));
    check(fhd_dpi_opcode_count() == 11, "header opcode count");
    for (int i = 0; i < 11; i++)
      check(fhd_dpi_opcode(i) == spec_opcodes[i] && fhd_dpi_opcode_beats(i) == spec_beats[i],
            $sformatf(
            "header opcode %0d is %02h with %0d beats, specification %02h with %0d",
            i,
            fhd_dpi_opcode(
                i
            ),
            fhd_dpi_opcode_beats(
                i
            ),
            spec_opcodes[i],
            spec_beats[i]
            ));
    check(fhd_dpi_status_count() == 10, "header status count");
    for (int i = 0; i < 10; i++)
      check(fhd_dpi_status(i) == i, $sformatf("header status %0d is %0d", i, fhd_dpi_status(i)));
    check(fhd_dpi_field_count() == 28, "header field count");
    for (int i = 0; i < 28; i++) begin
      spec_fields[i] = ((64'h1 << spec_field_width[i]) - 1) << spec_field_lsb[i];
      check(fhd_dpi_field_mask(i) == spec_fields[i], $sformatf(
            "header field %0d covers %016h, specification %016h",
            i,
            fhd_dpi_field_mask(
                i
            ),
            spec_fields[i]
            ));
    end
  endtask

  // Read reset values
  task check_reset_values();
    for (int i = 0; i < fhd_dpi_register_count(); i++) begin
      bit [31:0] data;
      bit [31:0] expected = '0;
      string name = fhd_dpi_register_name(i);
      env.axil_read(12'(fhd_dpi_register_address(i)), data);
      case (name)
        "ID": expected = fhd_dpi_id_value();
        "VERSION": expected = fhd_dpi_version_value();
        "STATUS": expected = fhd_dpi_status_bits(2);
        "SWEEP_ROW": expected = fhd_dpi_sweep_rows();
        "IRQ_STATUS": expected = fhd_dpi_irq_bits(1);
        default: expected = '0;
      endcase
      check(data == expected, $sformatf(
            "%s at %03h reads %08h after reset, expected %08h",
            name,
            fhd_dpi_register_address(
                i
            ),
            data,
            expected
            ));
    end
    for (int p = 0; p < fhd_dpi_pools(); p++) begin
      bit [31:0] data;
      env.axil_read(12'(fhd_dpi_pool_free_address(p)), data);
      check(data == PoolResetFree[p], $sformatf(
            "POOL_FREE[%0d] reads %0d after reset, expected %0d", p, data, PoolResetFree[p]));
    end
  endtask

  // Queue a header-built packet
  task send(bit [63:0] beats[$], int status_index, string text);
    names.push_back(text);
    tags.push_back(beats[0][15:8]);
    wanted.push_back(int'(fhd_dpi_status(status_index)));
    env.raw_packet(beats, int'(fhd_dpi_status(status_index)));
  endtask

  function bit [7:0] opcode_of(string op);
    case (op)
      "NOP": return 8'(fhd_dpi_opcode(0));
      "ROUTE_INSERT": return 8'(fhd_dpi_opcode(1));
      "ROUTE_REPLACE": return 8'(fhd_dpi_opcode(2));
      "ROUTE_DELETE": return 8'(fhd_dpi_opcode(3));
      "HOST_INSERT": return 8'(fhd_dpi_opcode(4));
      "HOST_REPLACE": return 8'(fhd_dpi_opcode(5));
      "HOST_DELETE": return 8'(fhd_dpi_opcode(6));
      "ACL_INSERT": return 8'(fhd_dpi_opcode(7));
      "ACL_DELETE": return 8'(fhd_dpi_opcode(8));
      default: return 8'hff;
    endcase
  endfunction

  // Decode completions with the header
  task check_completions();
    settle();
    foreach (tags[i]) begin
      bit [63:0] word = '0;
      bit found = 1'b0;
      for (int n = completions.size() - 1; n >= 0 && !found; n--) begin
        if (fhd_dpi_cpl_tag(completions[n]) == tags[i]) begin
          word  = completions[n];
          found = 1'b1;
        end
      end
      check(found && fhd_dpi_cpl_status(word) == wanted[i], $sformatf(
            "%s: completion %016h, header status %0d expected", names[i], word, wanted[i]));
      if (found)
        progress($sformatf(
                 "%s: opcode %02h status %0d cycles %0d stash %0d moves %0d",
                 names[i],
                 fhd_dpi_cpl_opcode(
                     word
                 ),
                 fhd_dpi_cpl_status(
                     word
                 ),
                 fhd_dpi_cpl_cycles(
                     word
                 ),
                 fhd_dpi_cpl_stash(
                     word
                 ),
                 fhd_dpi_cpl_moves(
                     word
                 )
                 ));
    end
    tags.delete();
    names.delete();
    wanted.delete();
  endtask

  task run();
    bit [127:0] host = {64'h2001_0db8_0077_0001, 64'h0000_0000_0000_00a1};
    bit [63:0] beats[$];
    key_item k;
    int vrf = 33;
    watch();

    progress("header constants against the specification");
    check_tables();
    progress("registers at the header's addresses after reset");
    check_reset_values();

    // Send every opcode
    progress("commands built from the header");
    send('{fhd_dpi_nop_beat0(env.take_tag())}, 0, "NOP");
    send('{fhd_dpi_range_beat0(env.take_tag(), 5, 1, 1000, 2000)}, 0, "RANGE_WRITE");
    beats = '{
        fhd_dpi_mask_beat0(env.take_tag(), 1, 1, 0, 'h3ff, 'hff, 0),
        fhd_dpi_ports_beat(0, 0),
        64'h0,
        64'h0,
        64'h0,
        64'hffff_ffff
    };
    send(beats, 0, "TUPLE_MASK");
    beats = '{
        fhd_dpi_acl_beat0(opcode_of("ACL_INSERT"), env.take_tag(), 1, vrf, 17, 0, 1, 5, 0, 0, 0),
        fhd_dpi_ports_beat(0, 0),
        64'h0,
        64'h0,
        64'h0,
        64'h0a01_0203,
        fhd_dpi_acl_beat6(77, 9, 'h5a)
    };
    send(beats, 0, "ACL_INSERT");
    beats = '{
        fhd_dpi_route_beat0(opcode_of("ROUTE_INSERT"), env.take_tag(), vrf, 0, 16, 'h1_2345),
        64'h0,
        64'h0a01_0000
    };
    send(beats, 0, "ROUTE_INSERT");
    beats[0] =
        fhd_dpi_route_beat0(opcode_of("ROUTE_REPLACE"), env.take_tag(), vrf, 0, 16, 'h2_3456);
    send(beats, 0, "ROUTE_REPLACE");
    beats = '{
        fhd_dpi_route_beat0(opcode_of("HOST_INSERT"), env.take_tag(), vrf, 0, 0, 'h3_4567),
        host[127:64],
        host[63:0]
    };
    send(beats, 0, "HOST_INSERT");
    beats[0] = fhd_dpi_route_beat0(opcode_of("HOST_REPLACE"), env.take_tag(), vrf, 0, 0, 'h4_5678);
    send(beats, 0, "HOST_REPLACE");
    check_completions();

    // Check inserts by lookups
    k = v4_key(vrf, 32'h0a01_0203);
    k.proto = 17;
    k.dport = 1500;
    expect_route(k, 1'b1, 1'b0, 'h2_3456);
    expect_acl(k, 1'b1, 77, 'h5a);
    k.dport = 2001;
    expect_acl(k, 1'b0, 0, 0);
    expect_route(v6_key(vrf, host), 1'b1, 1'b1, 'h4_5678);
    step("inserts and replaces seen by lookups");

    // Send deletes and refusals
    beats = '{
        fhd_dpi_acl_beat0(opcode_of("ACL_DELETE"), env.take_tag(), 1, vrf, 17, 0, 1, 5, 0, 0, 0),
        fhd_dpi_ports_beat(0, 0),
        64'h0,
        64'h0,
        64'h0,
        64'h0a01_0203
    };
    send(beats, 0, "ACL_DELETE");
    beats = '{
        fhd_dpi_route_beat0(opcode_of("ROUTE_DELETE"), env.take_tag(), vrf, 0, 16, 0),
        64'h0,
        64'h0a01_0000
    };
    send(beats, 0, "ROUTE_DELETE");
    beats = '{
        fhd_dpi_route_beat0(opcode_of("HOST_DELETE"), env.take_tag(), vrf, 0, 0, 0),
        host[127:64],
        host[63:0]
    };
    send(beats, 0, "HOST_DELETE");
    beats[0] = fhd_dpi_route_beat0(opcode_of("HOST_DELETE"), env.take_tag(), vrf, 0, 0, 0);
    send(beats, 2, "HOST_DELETE again");
    send('{fhd_dpi_nop_beat0(env.take_tag()) | 64'h07}, 5, "unknown opcode 07");
    send('{fhd_dpi_nop_beat0(env.take_tag()), 64'h0}, 6, "NOP of two beats");
    beats = '{
        fhd_dpi_route_beat0(opcode_of("ROUTE_INSERT"), env.take_tag(), vrf, 0, 33, 1),
        64'h0,
        64'h0a01_0000
    };
    send(beats, 6, "IPv4 /33");
    beats = '{
        fhd_dpi_acl_beat0(opcode_of("ACL_INSERT"), env.take_tag(), 2, vrf, 17, 0, 0, 0, 0, 0, 0),
        fhd_dpi_ports_beat(0, 0),
        64'h0,
        64'h0,
        64'h0,
        64'h0,
        fhd_dpi_acl_beat6(78, 1, 1)
    };
    send(beats, 7, "ACL_INSERT in unconfigured tuple 2");
    check_completions();
    k.dport = 1500;
    expect_route(k, 1'b0, 1'b0, 0);
    expect_acl(k, 1'b0, 0, 0);
    expect_route(v6_key(vrf, host), 1'b0, 1'b0, 0);
    step("deletes seen by lookups");
    env.expect_register(12'(fhd_dpi_register_address(10)), env.scoreboard.cmd_count, "CMD_COUNT");
    env.expect_register(12'(fhd_dpi_register_address(11)), 5, "CMD_ERRORS");
  endtask
`else
  task run();
    check(1'b0,
          "built without dv/tests/fhd_regs_dpi.c and +define+FHD_REGS_DPI, header not checked");
  endtask
`endif
endclass

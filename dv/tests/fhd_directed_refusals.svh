// Refused command tests

class fhd_test_refusals extends fhd_directed_base;
  function new(string name = "refusals");
    super.new(name);
  endfunction

  // Send a packet cut short or grown by extra beats
  task resized(fhd_command c, int beats);
    bit [63:0] packet[$] = c.beats;
    while (packet.size() > beats) void'(packet.pop_back());
    while (packet.size() < beats) packet.push_back({$urandom(), $urandom()});
    env.raw_packet(packet, StatusBadLength);
    after($sformatf("%s in %0d beats refused", opcode_name(c.opcode), beats));
  endtask

  task both_sizes(fhd_command c);
    int beats = c.beats.size();
    if (beats > 1) resized(c, beats - 1);
    resized(c, beats + 1);
  endtask

  task run();
    bit [127:0] host = fhd_key_gen::random_addr();
    bit [127:0] other = fhd_key_gen::random_addr();
    bit [7:0] unknown[$] = '{
        8'h07,
        8'h0C,
        8'h0D,
        8'h0E,
        8'h0F,
        8'h10,
        8'h41,
        8'h81,
        8'h88,
        8'h8B,
        8'hC0,
        8'hFF
    };
    int sizes[$] = '{1, 3, 6, 7, 2, 12, 3, 3, 7, 1, 5, 4};
    acl_mask m = no_mask();
    acl_rule r;
    acl_rule absent;
    bit [63:0] packet[$];
    bit [31:0] data;
    int lengths_v4[$] = '{33, 34, 66, 128, 255};
    int lengths_v6[$] = '{67, 127, 128, 255};
    watch();

    // Tables to protect
    progress("tables to protect");
    env.route_insert(5, 1'b0, 128'h0a00_0000, 8, 'h8_0008, StatusOk);
    env.route_insert(5, 1'b1, 128'h2001_0db8_0000_0000_0000_0000_0000_0000, 32, 'h8_0032, StatusOk);
    env.host_insert(5, host, 'h8_0128, StatusOk);
    env.range_write(0, 1'b0, 1000, 2000, StatusOk);
    m.proto = '1;
    m.dport = '1;
    env.tuple_mask(0, 1'b1, 1'b0, m, StatusOk);
    r = make_rule(0, 1'b0, 0, -1, 77, 4);
    r.proto = 6;
    r.dport = 443;
    env.acl_insert(r, StatusOk);
    absent = make_rule(0, 1'b0, -1, -1, 78, 9);
    absent.proto = 17;
    absent.dport = 53;
    probes.push_back(v4_key(5, 32'h0a01_0203));
    probes.push_back(v4_key(5, 32'h0b01_0203));
    probes.push_back(v6_key(5, 128'h2001_0db8_0000_0000_0000_0000_0000_0001));
    probes.push_back(v6_key(5, 128'h2001_0db9_0000_0000_0000_0000_0000_0001));
    probes.push_back(v6_key(5, host));
    probes.push_back(v6_key(5, other));
    probes.push_back(rule_key(r));
    probes.push_back(rule_key(absent));
    begin
      key_item k = rule_key(r);
      k.sport = 1500;
      probes.push_back(k);
      k.sport = 2001;
      probes.push_back(k);
    end
    after("tables loaded");

    // Unknown opcodes of many lengths
    progress("unknown opcodes");
    foreach (unknown[i]) begin
      fhd_command c = fhd_command::route(
          OpRouteInsert, 8'(i), 5, 1'b0, 128'h0b00_0000, 8, 'h8_1111
      );
      packet.delete();
      packet.push_back({c.beats[0][63:8], unknown[i]});
      while (packet.size() < sizes[i]) packet.push_back({$urandom(), $urandom()});
      env.raw_packet(packet, StatusBadOpcode);
      after($sformatf("opcode %02h in %0d beats refused", unknown[i], sizes[i]));
    end

    // Every opcode one beat short and one beat long
    progress("known opcodes one beat short and one beat long");
    both_sizes(fhd_command::nop(8'h30));
    both_sizes(fhd_command::route(OpRouteInsert, 8'h31, 5, 1'b0, 128'h0b00_0000, 8, 'h8_2222));
    both_sizes(fhd_command::route(OpRouteReplace, 8'h32, 5, 1'b0, 128'h0a00_0000, 8, 'h8_3333));
    both_sizes(fhd_command::route(OpRouteDelete, 8'h33, 5, 1'b0, 128'h0a00_0000, 8, 0));
    both_sizes(fhd_command::host(OpHostInsert, 8'h34, 5, other, 'h8_4444));
    both_sizes(fhd_command::host(OpHostReplace, 8'h35, 5, host, 'h8_5555));
    both_sizes(fhd_command::host(OpHostDelete, 8'h36, 5, host, 0));
    both_sizes(fhd_command::acl(OpAclInsert, 8'h37, absent));
    both_sizes(fhd_command::acl(OpAclDelete, 8'h38, r));
    both_sizes(fhd_command::tuple_mask(8'h39, 2, 1'b1, 1'b1, m));
    both_sizes(fhd_command::range_write(8'h3a, 0, 1'b1, 0, 65535));

    // Long packets
    progress("long packets");
    resized(fhd_command::route(OpRouteInsert, 8'h40, 5, 1'b0, 128'h0b00_0000, 8, 'h8_6666), 40);
    resized(fhd_command::nop(8'h41), 17);
    resized(fhd_command::acl(OpAclInsert, 8'h42, absent), 200);
    packet.delete();
    packet.push_back(64'h0000_0000_0000_4333);
    repeat (63) packet.push_back({$urandom(), $urandom()});
    env.raw_packet(packet, StatusBadOpcode);
    env.nop(StatusOk);
    after("long packets refused");

    // Prefix lengths past the family limit
    progress("prefix lengths past the limit");
    foreach (lengths_v4[i]) begin
      env.route_insert(5, 1'b0, 128'h0b00_0000, lengths_v4[i], 'h8_7777, StatusBadLength);
      env.route_replace(5, 1'b0, 128'h0a00_0000, lengths_v4[i], 'h8_7777, StatusBadLength);
      env.route_delete(5, 1'b0, 128'h0a00_0000, lengths_v4[i], StatusBadLength);
      after($sformatf("IPv4 /%0d refused", lengths_v4[i]));
    end
    foreach (lengths_v6[i]) begin
      env.route_insert(5, 1'b1, host, lengths_v6[i], 'h8_8888, StatusBadLength);
      env.route_replace(5, 1'b1, 128'h2001_0db8_0000_0000_0000_0000_0000_0000, lengths_v6[i],
                        'h8_8888, StatusBadLength);
      env.route_delete(5, 1'b1, host, lengths_v6[i], StatusBadLength);
      after($sformatf("IPv6 /%0d refused", lengths_v6[i]));
    end

    // Limits themselves are accepted
    env.route_insert(5, 1'b0, 128'h0b01_0203, 32, 'h8_0033, StatusOk);
    env.route_insert(5, 1'b1, host, 66, 'h8_0066, StatusOk);
    probes.push_back(v4_key(5, 32'h0b01_0203));
    probes.push_back(v6_key(5, host ^ 1));
    after("IPv4 /32 and IPv6 /66 accepted");

    // Reserved bits set in accepted commands
    progress("reserved bits are ignored");
    begin
      fhd_command c = fhd_command::host(OpHostInsert, 8'h50, 6, other, 'h8_9999);
      c.beats[0][39:26] = 14'h3fff;
      c.beats[0][63:60] = 4'hf;
      env.raw_packet(c.beats, StatusOk);
      probes.push_back(v6_key(6, other));
      c = fhd_command::route(OpRouteInsert, 8'h51, 6, 1'b0, 128'h0c00_0000, 8, 'h8_aaaa);
      c.beats[0][31:27] = 5'h1f;
      c.beats[0][63:60] = 4'hf;
      env.raw_packet(c.beats, StatusOk);
      probes.push_back(v4_key(6, 32'h0c12_3456));
      c = fhd_command::range_write(8'h52, 1, 1'b0, 7, 9);
      c.beats[0][23:22] = 2'h3;
      c.beats[0][31:25] = 7'h7f;
      env.raw_packet(c.beats, StatusOk);
      c = fhd_command::nop(8'h53);
      c.beats[0][63:16] = {$urandom(), 16'($urandom())};
      env.raw_packet(c.beats, StatusOk);
    end
    after("reserved bits checked");

    // Error cause raised
    env.axil_read(RegIrqStatus, data);
    check(data[IrqError], $sformatf("IRQ_STATUS %0h without the error cause", data));

    // Traffic over the protected tables
    progress("random keys at every ready cycle");
    env.start_traffic();
    env.cycles(3000);
    env.stop_traffic();
    step("done");
  endtask
endclass

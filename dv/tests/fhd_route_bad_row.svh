// Corrupted node rows

// Rows that no command writes, planted in the node memories through the testbench's memory
// backdoor: a skip row whose chain would pass level 10, the free-block tag and a root typed as a
// skip row. Lookups through each must end above it, route commands that walk to it or would merge
// its chain must complete BAD_ROW and change no memory word, and everything must work again once
// the row is restored.
class fhd_route_bad_row extends fhd_route_skip_base;
  // Memories of the backdoor, and the node row fields of the specification
  localparam int BankRoot = 12;
  localparam int Banks = 13;
  localparam int TypeBit = 162;
  localparam int LevelsLsb = 70;
  localparam int ExtBitmapLsb = 35;
  localparam int ChildBaseLsb = 19;

  fhd_backdoor backdoor;
  int vrf_base;
  longint sums[Banks];
  int bad_commands;

  function new(string name = "route_bad_row");
    super.new(name);
  endfunction

  // Follow a key from its VRF root down to the row that the walk reads at a level
  task locate(int vrf, bit v6, bit [127:0] addr, int level, output int row,
              output bit [226:0] word);
    bit [226:0] root;
    bit [65:0] key = key_of(v6, addr);
    int at = 0;
    backdoor.read(BankRoot, (v6 ? 1024 : 0) + vrf, root);
    check(root[11], $sformatf("VRF %0d has a root", vrf));
    row = int'(root[10:0]);
    backdoor.read(0, row, word);
    while (at < level) begin
      if (word[TypeBit]) begin
        check(word[LevelsLsb+:4] != 0, $sformatf("level %0d row %0d passes levels", at, row));
        if (word[LevelsLsb+:4] == 0) return;
        at += int'(word[LevelsLsb+:4]);
        row = int'(word[15:0]);
      end else begin
        bit [63:0] ext = word[ExtBitmapLsb+:64];
        int chunk = int'(key[65-6*at-:6]);
        check(ext[chunk], $sformatf("level %0d row %0d has the key's child", at, row));
        row = int'(word[ChildBaseLsb+:16]) + $countones(ext & ((64'h1 << chunk) - 1));
        at++;
      end
      backdoor.read(at, row, word);
    end
    check(at == level, $sformatf("the walk reads a row at level %0d, not only at %0d", level, at));
  endtask

  // Checksum every node, result and root table row
  task take_sums(output longint taken[Banks]);
    for (int bank = 0; bank < Banks; bank++) backdoor.checksum(bank, taken[bank]);
  endtask

  // Wait until the last release has written its free-list words, which it does after the 64-cycle
  // delay and over many update slots
  task drain_releases();
    env.wait_released();
    env.cycles(1024);
  endtask

  // Take the sums once every lookup has drained and every unlinked block has been released
  task settle_sums();
    stop_flood();
    drain_releases();
    take_sums(sums);
    flood_probes();
  endtask

  task check_unchanged(string what);
    longint now[Banks];
    take_sums(now);
    for (int bank = 0; bank < Banks; bank++)
      check(now[bank] == sums[bank], $sformatf("%s: memory %0d changed", what, bank));
  endtask

  // Drain every lookup, then change a row and tell the model which routes it hides
  task swap_row(int level, int row, bit [226:0] word, int vrf, bit v6, bit [127:0] addr, bit plant);
    stop_flood();
    drain_releases();
    backdoor.write(level, row, word);
    if (plant) begin
      fhd_model::planted_row planted;
      planted.v6 = v6;
      planted.vrf = 10'(vrf);
      planted.level = level;
      planted.path = key_of(v6, addr);
      env.model.planted.push_back(planted);
    end else begin
      env.model.planted.delete();
    end
    take_sums(sums);
    flood_probes();
    probe_all();
  endtask

  // A route command that must complete BAD_ROW and leave every memory word as it was
  task refused(bit [7:0] opcode, int vrf, bit v6, bit [127:0] addr, int length, string what);
    progress($sformatf("%s, expecting BAD_ROW", what));
    skip_step(opcode, vrf, v6, addr, length, hop_of(vrf, length) ^ 'h40000, StatusBadRow);
    check_unchanged(what);
    bad_commands++;
  endtask

  // A skip row whose chain would run past level 10, on an IPv6 path with rows at levels 0 to 10
  task chain_too_long(int vrf, bit [127:0] path);
    int row;
    bit [226:0] word;
    bit [226:0] bad;
    progress($sformatf("VRF %0d: skip row at level 3 stretched past the last level", vrf));
    locate(vrf, 1'b1, path, 3, row, word);
    check(word[TypeBit] && word[LevelsLsb+:4] == 3, "level 3 holds a skip row of three levels");
    bad = word;
    bad[LevelsLsb+:4] = 4'd8;
    swap_row(3, row, bad, vrf, 1'b1, path, 1'b1);
    refused(OpRouteInsert, vrf, 1'b1, path, 30, "insert /30 below the row");
    refused(OpRouteDelete, vrf, 1'b1, path, 40, "delete /40 below the row");
    refused(OpRouteReplace, vrf, 1'b1, path, 66, "replace /66 below the row");
    refused(OpRouteInsert, vrf, 1'b1, branch_at(1'b1, path, 8), 66, "insert /66 off the path");

    // Commands that stop above the row still run
    progress("insert and delete /14 above the row");
    insert_route(vrf, 1'b1, path, 14);
    delete_route(vrf, 1'b1, path, 14);
    settle_sums();

    // Without /16 the level-2 node would join the chain below it, which starts at the row
    refused(OpRouteDelete, vrf, 1'b1, path, 16,
            "delete /16, whose node would join the row's chain");

    progress("row restored");
    swap_row(3, row, word, vrf, 1'b1, path, 1'b0);
    delete_route(vrf, 1'b1, path, 40);
    insert_route(vrf, 1'b1, path, 40);
  endtask

  // The free-block tag, a skip row of zero levels, in place of the level-7 skip row
  task free_tag(int vrf, bit [127:0] path);
    int row;
    bit [226:0] word;
    bit [226:0] bad;
    progress($sformatf("VRF %0d: free-block tag in place of the skip row at level 7", vrf));
    locate(vrf, 1'b1, path, 7, row, word);
    check(word[TypeBit] && word[LevelsLsb+:4] == 3, "level 7 holds a skip row of three levels");
    bad = word;
    bad[LevelsLsb+:4] = 4'd0;
    swap_row(7, row, bad, vrf, 1'b1, path, 1'b1);
    refused(OpRouteReplace, vrf, 1'b1, path, 66, "replace /66 below the tag");
    refused(OpRouteDelete, vrf, 1'b1, path, 66, "delete /66 below the tag");
    refused(OpRouteInsert, vrf, 1'b1, path, 44, "insert /44 at the tag's level");
    refused(OpRouteInsert, vrf, 1'b1, path, 52, "insert /52 below the tag");

    progress("row restored");
    swap_row(7, row, word, vrf, 1'b1, path, 1'b0);
    replace_route(vrf, 1'b1, path, 66);
  endtask

  // A root row typed as a skip row, which hides every route of its VRF
  task bad_root(int vrf, bit [127:0] addr);
    int row;
    bit [226:0] word;
    bit [226:0] bad;
    progress($sformatf("VRF %0d IPv4: root typed as a skip row", vrf));
    insert_route(vrf, 1'b0, addr, 8);
    insert_route(vrf, 1'b0, addr, 24);
    locate(vrf, 1'b0, addr, 0, row, word);
    bad = word;
    bad[TypeBit] = 1'b1;
    bad[LevelsLsb+:4] = 4'd2;
    swap_row(0, row, bad, vrf, 1'b0, addr, 1'b1);
    refused(OpRouteInsert, vrf, 1'b0, addr, 16, "insert /16 under the root");
    refused(OpRouteDelete, vrf, 1'b0, addr, 24, "delete /24 under the root");

    progress("row restored");
    swap_row(0, row, word, vrf, 1'b0, addr, 1'b0);
    delete_route(vrf, 1'b0, addr, 24);
    delete_route(vrf, 1'b0, addr, 8);
  endtask

  task run();
    bit [127:0] path = random_path(1'b1);
    backdoor = new();
    check(backdoor.vif != null, "the memory backdoor is bound into the testbench");
    if (backdoor.vif == null) return;
    begin_test();
    vrf_base = $urandom_range(900);

    // Rows at every level: a root, skip rows at levels 1, 3 and 7, nodes at levels 2, 6 and 10
    progress($sformatf("VRF %0d: /16, /40 and /66 on one IPv6 path", vrf_base));
    insert_route(vrf_base, 1'b1, path, 16);
    insert_route(vrf_base, 1'b1, path, 40);
    insert_route(vrf_base, 1'b1, path, 66);
    expect_skip(3, 2, "skip rows at levels 3 and 7");

    chain_too_long(vrf_base, path);
    free_tag(vrf_base, path);
    bad_root(vrf_base + 1, random_path(1'b0));

    delete_route(vrf_base, 1'b1, path, 66);
    delete_route(vrf_base, 1'b1, path, 40);
    delete_route(vrf_base, 1'b1, path, 16);
    check(bad_commands == 11, $sformatf(
          "%0d commands refused with BAD_ROW, 11 planned", bad_commands));
    finish_skip();
  endtask
endclass

// Trie walk checker

module fhd_trie_chk
  import fhd_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic [      PHASE_W-1:0] phase,
    input logic                     sweep,
    input logic                     walk_valid,
    input logic                     walk_root_valid,
    input logic [       LEVELS-1:0] read_en,
    input logic                     best_valid,
    input logic                     best_hit,
    input logic                     slash48_active,
    input logic                     slash48_hit,
    input logic                     slash48_own_hit,
    input logic [RESULT_ADDR_W-1:0] slash48_ptr,
    input logic [RESULT_ADDR_W-1:0] slash48_base,
    input logic [ INT_BITMAP_W-1:0] slash48_int_bitmap
);

  localparam int unsigned WALK_CYCLES = OFS_RESULT - OFS_LEVEL0;
  localparam int unsigned AGE_W = $clog2(WALK_CYCLES + 1);
  localparam int unsigned SLASH48_LAST = INT_BITMAP_W + SLASH48_BITMAP_W - 1;

  logic [        AGE_W-1:0] age;
  logic                     settled;
  logic [  WALK_CYCLES-1:0] valid_history;
  logic [  WALK_CYCLES-1:0] root_history;
  logic [       LEVELS-2:0] parent_read    [LEVEL_CYCLES];
  logic [RESULT_ADDR_W-1:0] slash48_offset;

  // Count cycles since reset until the pipeline holds only fresh walks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (!settled) begin
      age <= age + 1'b1;
    end
  end

  assign settled = (age == AGE_W'(WALK_CYCLES));

  // Delay the walk and the node reads
  always_ff @(posedge clk) begin
    valid_history  <= {valid_history[WALK_CYCLES-2:0], walk_valid};
    root_history   <= {root_history[WALK_CYCLES-2:0], walk_root_valid};
    parent_read[0] <= read_en[LEVELS-2:0];
    for (int stage = 1; stage < LEVEL_CYCLES; stage++) begin
      parent_read[stage] <= parent_read[stage-1];
    end
  end

  assign slash48_offset = slash48_ptr - slash48_base;

  // Control outputs are known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {read_en, best_valid, best_hit}
  ));

  // Lookups are held off during the sweep
  a_no_walk_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep |-> !walk_valid);

  // Best match leaves a fixed time after the walk starts
  a_best_empty_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !settled |-> !best_valid);

  a_best_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> best_valid == valid_history[WALK_CYCLES-1]);

  // A hit needs a valid result and a valid root
  a_hit_valid :
  assert property (@(posedge clk) disable iff (!rst_n) best_hit |-> best_valid);

  a_no_root_misses :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && best_valid && !root_history[WALK_CYCLES-1] |-> !best_hit);

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam logic [PHASE_W-1:0] UPDATE_PHASE = update_phase(OFS_LEVEL0 + LEVEL_CYCLES * level);

    // Node reads never meet the bank's update cycle
    a_read_outside_update :
    assert property (@(posedge clk) disable iff (!rst_n) read_en[level] |-> phase != UPDATE_PHASE);

    // Levels after the end of a walk stay idle
    if (level > 0) begin : g_follow
      a_read_follows_parent :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_en[level] |-> parent_read[LEVEL_CYCLES-1][level-1]);
    end
  end

  // Level-7 results stay inside the node's array of up to 127 words
  a_slash48_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      slash48_own_hit |-> slash48_offset <= RESULT_ADDR_W'(SLASH48_LAST));

  // A /48 result follows every internal result of its node
  a_slash48_after_internal :
  assert property (@(posedge clk) disable iff (!rst_n)
      slash48_active && slash48_hit |-> slash48_offset >= RESULT_ADDR_W'($countones(
      slash48_int_bitmap
  )));

endmodule

bind fhd_trie fhd_trie_chk u_trie_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase(slot.phase),
    .sweep(slot.sweep),
    .walk_valid(walk.valid),
    .walk_root_valid(walk.root_valid),
    .read_en(read_en),
    .best_valid(best.valid),
    .best_hit(best.hit),
    .slash48_active(g_level[fhd_pkg::SLASH48_LEVEL].u_level.data_active),
    .slash48_hit(g_level[fhd_pkg::SLASH48_LEVEL].u_level.beyond_hit),
    .slash48_own_hit(g_level[fhd_pkg::SLASH48_LEVEL].u_level.own_hit),
    .slash48_ptr(g_level[fhd_pkg::SLASH48_LEVEL].u_level.own_ptr),
    .slash48_base(g_level[fhd_pkg::SLASH48_LEVEL].u_level.node.result_base),
    .slash48_int_bitmap(g_level[fhd_pkg::SLASH48_LEVEL].u_level.node.int_bitmap)
);

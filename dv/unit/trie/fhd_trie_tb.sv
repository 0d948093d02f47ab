// Trie unit testbench

module fhd_trie_tb;
  import fhd_pkg::*;
  import fhd_trie_tb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned KEY_STAGES = OFS_LEVEL0;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;

  logic clk;

  fhd_trie_tb_if tb (.clk(clk));
  fhd_slot_if slot ();
  fhd_walk_if walk ();
  fhd_best_if best ();
  fhd_bank_if #(
      .ADDR_W(NODE_ADDR_W),
      .DATA_W(NODE_PORT_W)
  ) node_port[LEVELS] ();

  logic      [KEY_STAGES-1:0] key_valid_pipe;
  logic                       root_valid_pipe[KEY_STAGES];
  logic      [ROOT_PTR_W-1:0] root_ptr_pipe  [KEY_STAGES];
  logic      [TRIE_KEY_W-1:0] trie_key_pipe  [KEY_STAGES];
  node_vif_t                  node_vif       [    LEVELS];
  bit        [          63:0] seed;
  tb_trie_test                test;
  longint unsigned            watchdog_cycles;

  // Run the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count cycles and slot phases
  always_ff @(posedge clk) begin
    tb.cycle <= tb.cycle + 1;
    if (!tb.rst_n) begin
      tb.phase <= '0;
    end else if (tb.phase == PHASE_W'(SLOT_PERIOD - 1)) begin
      tb.phase <= '0;
    end else begin
      tb.phase <= tb.phase + 1'b1;
    end
  end

  initial tb.cycle = 0;

  assign slot.phase = tb.phase;
  assign slot.sweep = 1'b0;
  assign slot.sweep_row = '0;

  // Delay accepted keys to the walk cycle as the key unit does
  always_ff @(posedge clk) begin
    if (!tb.rst_n) begin
      key_valid_pipe <= '0;
    end else begin
      key_valid_pipe <= {key_valid_pipe[KEY_STAGES-2:0], tb.key_valid};
    end
    root_valid_pipe[0] <= tb.root_valid;
    root_ptr_pipe[0]   <= tb.root_ptr;
    trie_key_pipe[0]   <= tb.trie_key;
    for (int stage = 1; stage < KEY_STAGES; stage++) begin
      root_valid_pipe[stage] <= root_valid_pipe[stage-1];
      root_ptr_pipe[stage]   <= root_ptr_pipe[stage-1];
      trie_key_pipe[stage]   <= trie_key_pipe[stage-1];
    end
  end

  assign walk.valid = key_valid_pipe[KEY_STAGES-1];
  assign walk.root_valid = root_valid_pipe[KEY_STAGES-1];
  assign walk.root_ptr = root_ptr_pipe[KEY_STAGES-1];
  assign walk.trie_key = trie_key_pipe[KEY_STAGES-1];

  // Connect the update ports
  for (genvar level = 0; level < LEVELS; level++) begin : g_port
    initial begin
      node_port[level].req = 1'b0;
      node_port[level].we = 1'b0;
      node_port[level].addr = '0;
      node_port[level].wdata = '0;
      node_vif[level] = node_port[level];
    end

    always_ff @(posedge clk) begin
      tb.ack_seen[level] <= node_port[level].ack;
    end
  end

  fhd_trie u_trie (
      .clk(clk),
      .rst_n(tb.rst_n),
      .slot(slot),
      .walk(walk),
      .node_port(node_port),
      .best(best)
  );

  assign tb.read_en = u_trie.read_en;
  assign tb.best_valid = best.valid;
  assign tb.best_hit = best.hit;
  assign tb.best_ptr = best.ptr;

  // End a run that hangs with a failure
  initial begin
    watchdog_cycles = WATCHDOG_CYCLES;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
  end

  always @(posedge clk) begin
    if (tb.cycle >= watchdog_cycles) begin
      $display("FAIL cycle %0d: watchdog, the test did not finish", tb.cycle);
      $display("%0d passed, %0d failed", (test == null) ? 0 : test.passed,
               (test == null) ? 1 : test.failed + 1);
      $finish(1);
    end
  end

  // Run the test
  initial begin
    seed = 64'd1;
    void'($value$plusargs("seed=%d", seed));
    tb.rst_n = 1'b0;
    tb.key_valid = 1'b0;
    @(negedge clk);
    $display("trie unit test, seed %0d", seed);
    test = new(tb, node_vif, seed);
    test.run();
    $display("%0d passed, %0d failed", test.passed, test.failed);
    $finish(0);
  end

endmodule

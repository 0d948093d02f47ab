// ACL unit testbench top

module fhd_acl_tb;
  import fhd_pkg::*;
  import fhd_acl_tb_pkg::*;

  logic clk = 1'b0;

  // Run the clock
  always #5 clk = ~clk;

  fhd_acl_tb_if tb (.clk(clk));

  fhd_slot_if slot ();
  fhd_cfg_if cfg ();
  fhd_probe_if probe ();
  fhd_stash_if stash ();
  fhd_acl_out_if verdict ();
  fhd_bank_if #(
      .ADDR_W(ACL_INDEX_W),
      .DATA_W(ACL_ROW_W)
  ) acl_port[ACL_BANKS] ();

  // Connect the testbench signals to the unit links
  assign slot.phase = tb.phase;
  assign slot.sweep = tb.sweep;
  assign slot.sweep_row = tb.sweep_row;

  assign cfg.tuples = tb.tuples;
  assign cfg.ranges = tb.ranges;
  assign cfg.tuple_we = 1'b0;
  assign cfg.tuple_index = '0;
  assign cfg.tuple_value = '0;
  assign cfg.range_we = 1'b0;
  assign cfg.range_index = '0;
  assign cfg.range_value = '0;

  assign probe.valid = tb.probe_valid;
  assign probe.key = tb.probe_key;
  assign probe.tuple_active = tb.tuple_active;
  assign probe.range_hit = tb.range_hit;
  assign probe.bucket = tb.bucket;

  for (genvar bank = 0; bank < ACL_BANKS; bank++) begin : g_port
    assign acl_port[bank].req = tb.bank_req[bank];
    assign acl_port[bank].we = tb.bank_we[bank];
    assign acl_port[bank].addr = tb.bank_addr[bank];
    assign acl_port[bank].wdata = tb.bank_wdata[bank];
    assign tb.bank_ack[bank] = acl_port[bank].ack;
  end

  assign stash.wr_req = tb.stash_req;
  assign stash.wr_index = tb.stash_index;
  assign stash.wr_entry = tb.stash_entry;
  assign tb.stash_ack = stash.wr_ack;
  assign tb.stash_entries = stash.entries;

  // Read every stash entry in turn, so that the checker compares each answer with its entry
  logic [STASH_INDEX_W-1:0] stash_read_index_q;

  always_ff @(posedge clk) begin
    if (!tb.rst_n) begin
      stash_read_index_q <= '0;
    end else begin
      stash_read_index_q <= stash_read_index_q + 1'b1;
    end
  end

  assign stash.rd_req = tb.rst_n;
  assign stash.rd_index = stash_read_index_q;

  assign tb.verdict_valid = verdict.valid;
  assign tb.verdict_hit = verdict.hit;
  assign tb.verdict_rule_id = verdict.rule_id;
  assign tb.verdict_action = verdict.action;

  fhd_acl u_acl (
      .clk(clk),
      .rst_n(tb.rst_n),
      .slot(slot),
      .cfg(cfg),
      .probe(probe),
      .acl_port(acl_port),
      .stash(stash),
      .verdict(verdict)
  );

  // Run every test
  initial begin
    acl_tb_test test;
    test = new(tb);
    test.run();
    $finish(0);
  end

endmodule

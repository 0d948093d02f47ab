// Top-level testbench

module fhd_tb;
  import fhd_tb_pkg::*;

  logic clk;

  fhd_tb_sys_if sys (.clk(clk));
  fhd_tb_key_if key (.clk(clk));
  fhd_tb_res_if res (.clk(clk));
  fhd_tb_stream_if cmd (.clk(clk));
  fhd_tb_stream_if cpl (.clk(clk));
  fhd_tb_axil_if axil (.clk(clk));

  // Free-running clock
  initial clk = 1'b0;
  always #1 clk = ~clk;

  fhd_top dut (
      .clk           (clk),
      .rst_n         (sys.rst_n),
      .key_valid     (key.key_valid),
      .key_ready     (key.key_ready),
      .key_tag       (key.key_tag),
      .key_vrf       (key.key_vrf),
      .key_family    (key.key_family),
      .key_src       (key.key_src),
      .key_dst       (key.key_dst),
      .key_proto     (key.key_proto),
      .key_sport     (key.key_sport),
      .key_dport     (key.key_dport),
      .key_dscp      (key.key_dscp),
      .res_valid     (res.res_valid),
      .res_tag       (res.res_tag),
      .res_route_hit (res.res_route_hit),
      .res_host_hit  (res.res_host_hit),
      .res_next_hop  (res.res_next_hop),
      .res_acl_hit   (res.res_acl_hit),
      .res_acl_action(res.res_acl_action),
      .res_acl_rule  (res.res_acl_rule),
      .s_cmd_tvalid  (cmd.tvalid),
      .s_cmd_tready  (cmd.tready),
      .s_cmd_tdata   (cmd.tdata),
      .s_cmd_tlast   (cmd.tlast),
      .m_cpl_tvalid  (cpl.tvalid),
      .m_cpl_tready  (cpl.tready),
      .m_cpl_tdata   (cpl.tdata),
      .m_cpl_tlast   (cpl.tlast),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .irq           (sys.irq)
  );

  // Pick the test and run it
  initial begin
    string name;
    int seed;
    longint limit;
    fhd_env env;
    fhd_test_base test;

    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("timeout=%d", limit)) limit = 3_000_000;
    void'($urandom(seed));
    $display("test %s, seed %0d", name, seed);

    env  = new(sys, key, res, cmd, cpl, axil, seed);
    test = fhd_test_create(name);
    if (test == null) begin
      $display("unknown test %s", name);
      $display("0 passed, 1 failed");
      $finish;
    end
    test.attach(env);
    env.start();

    // Stop a hung run
    fork
      begin
        wait (sys.cycle >= limit);
        env.scoreboard.fail($sformatf("timeout after %0d cycles", limit));
        env.report();
        $finish;
      end
    join_none

    // Reseed the test thread once the memories have filled themselves
    env.reset_dut(16);
    void'($urandom(seed));
    test.run();
    env.report();
    $finish;
  end
endmodule

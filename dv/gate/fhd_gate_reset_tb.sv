// Reset from unknown state on the synthesized netlist
`timescale 1ns / 1ps

module fhd_gate_reset_tb;
  localparam int TagWidth = 8;
  localparam int VrfWidth = 10;
  localparam int AddrWidth = 128;
  localparam int ProtoWidth = 8;
  localparam int PortWidth = 16;
  localparam int DscpWidth = 6;
  localparam int NextHopWidth = 20;
  localparam int ActionWidth = 8;
  localparam int RuleIdWidth = 14;
  localparam int BeatWidth = 64;
  localparam int RegAddrWidth = 12;
  localparam int RegDataWidth = 32;
  localparam int Controls = 10;

  logic clk;
  logic rst_n;
  logic key_ready;
  logic res_valid;
  logic [TagWidth-1:0] res_tag;
  logic res_route_hit;
  logic res_host_hit;
  logic [NextHopWidth-1:0] res_next_hop;
  logic res_acl_hit;
  logic [ActionWidth-1:0] res_acl_action;
  logic [RuleIdWidth-1:0] res_acl_rule;
  logic s_cmd_tready;
  logic m_cpl_tvalid;
  logic [BeatWidth-1:0] m_cpl_tdata;
  logic m_cpl_tlast;
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [RegDataWidth-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;
  logic [Controls-1:0] controls;
  int reset_cycles;
  int run_cycles;
  int cycle;
  int errors;
  int ready_cycle;

  string names[Controls] = '{
      "key_ready",
      "res_valid",
      "s_cmd_tready",
      "m_cpl_tvalid",
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid",
      "irq"
  };

  fhd_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .key_valid     (1'b0),
      .key_ready     (key_ready),
      .key_tag       ({TagWidth{1'b0}}),
      .key_vrf       ({VrfWidth{1'b0}}),
      .key_family    (1'b0),
      .key_src       ({AddrWidth{1'b0}}),
      .key_dst       ({AddrWidth{1'b0}}),
      .key_proto     ({ProtoWidth{1'b0}}),
      .key_sport     ({PortWidth{1'b0}}),
      .key_dport     ({PortWidth{1'b0}}),
      .key_dscp      ({DscpWidth{1'b0}}),
      .res_valid     (res_valid),
      .res_tag       (res_tag),
      .res_route_hit (res_route_hit),
      .res_host_hit  (res_host_hit),
      .res_next_hop  (res_next_hop),
      .res_acl_hit   (res_acl_hit),
      .res_acl_action(res_acl_action),
      .res_acl_rule  (res_acl_rule),
      .s_cmd_tvalid  (1'b0),
      .s_cmd_tready  (s_cmd_tready),
      .s_cmd_tdata   ({BeatWidth{1'b0}}),
      .s_cmd_tlast   (1'b0),
      .m_cpl_tvalid  (m_cpl_tvalid),
      .m_cpl_tready  (1'b1),
      .m_cpl_tdata   (m_cpl_tdata),
      .m_cpl_tlast   (m_cpl_tlast),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr ({RegAddrWidth{1'b0}}),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  ({RegDataWidth{1'b0}}),
      .s_axil_wstrb  ({(RegDataWidth / 8) {1'b0}}),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr ({RegAddrWidth{1'b0}}),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  assign controls = {
    irq,
    s_axil_rvalid,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_wready,
    s_axil_awready,
    m_cpl_tvalid,
    s_cmd_tready,
    res_valid,
    key_ready
  };

  // Free-running clock
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Hold reset, release it and check the controls once per cycle
  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 16;
    if (!$value$plusargs("run_cycles=%d", run_cycles)) run_cycles = 12000;
    errors = 0;
    ready_cycle = -1;
    rst_n = 1'b0;
    $display("gate reset: %0d cycles in reset, then %0d cycles running", reset_cycles, run_cycles);

    for (cycle = 0; cycle < reset_cycles + run_cycles; cycle++) begin
      @(posedge clk);
      #0.5;

      // Skip the first edge, which only loads the reset values
      if (cycle > 0) begin
        for (int index = 0; index < Controls; index++) begin
          if (controls[index] !== 1'b0 && controls[index] !== 1'b1) begin
            if (errors < 20)
              $display("gate reset: cycle %0d, %s is %b", cycle, names[index], controls[index]);
            errors++;
          end else if (cycle < reset_cycles && controls[index] !== 1'b0) begin
            if (errors < 20)
              $display("gate reset: cycle %0d, %s is high in reset", cycle, names[index]);
            errors++;
          end
        end
      end

      if (ready_cycle < 0 && key_ready === 1'b1) begin
        ready_cycle = cycle - reset_cycles;
        $display("gate reset: key_ready rose %0d cycles after reset", ready_cycle);
      end
      if (cycle == reset_cycles - 1) rst_n = 1'b1;
      if (cycle % 1000 == 0) begin
        $display("gate reset: cycle %0d, %0d errors", cycle, errors);
        $fflush();
      end
    end

    if (ready_cycle < 0) begin
      $display("gate reset: key_ready never rose");
      errors++;
    end
    $display("gate reset: %0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    $finish;
  end
endmodule

// Command, completion and register control

module fhd_ctl
  import fhd_pkg::*;
#(
    // Only the formal harness shortens the sweep
    parameter int unsigned SWEEP_LENGTH = SWEEP_ROWS
) (
    input logic clk,
    input logic rst_n,

    // Lookup admission
    input  logic key_valid,
    output logic key_ready,

    // Command stream
    input  logic                  s_cmd_tvalid,
    output logic                  s_cmd_tready,
    input  logic [CMD_BEAT_W-1:0] s_cmd_tdata,
    input  logic                  s_cmd_tlast,

    // Completion stream
    output logic                  m_cpl_tvalid,
    input  logic                  m_cpl_tready,
    output logic [CMD_BEAT_W-1:0] m_cpl_tdata,
    output logic                  m_cpl_tlast,

    // Register access
    input  logic                    s_axil_awvalid,
    output logic                    s_axil_awready,
    input  logic [  REG_ADDR_W-1:0] s_axil_awaddr,
    input  logic [             2:0] s_axil_awprot,
    input  logic                    s_axil_wvalid,
    output logic                    s_axil_wready,
    input  logic [  REG_DATA_W-1:0] s_axil_wdata,
    input  logic [REG_DATA_W/8-1:0] s_axil_wstrb,
    output logic                    s_axil_bvalid,
    input  logic                    s_axil_bready,
    output logic [             1:0] s_axil_bresp,
    input  logic                    s_axil_arvalid,
    output logic                    s_axil_arready,
    input  logic [  REG_ADDR_W-1:0] s_axil_araddr,
    input  logic [             2:0] s_axil_arprot,
    output logic                    s_axil_rvalid,
    input  logic                    s_axil_rready,
    output logic [  REG_DATA_W-1:0] s_axil_rdata,
    output logic [             1:0] s_axil_rresp,
    output logic                    irq,

    // Unit links
    fhd_slot_if.ctl slot,
    fhd_cmd_if.ctl  route_cmd,
    fhd_cmd_if.ctl  acl_cmd,
    fhd_stat_if.ctl stat
);

  localparam int unsigned CMD_BUFFERS = 2;
  localparam int unsigned CPL_DEPTH = CPL_QUEUE_DEPTH;
  localparam int unsigned FILL_W = BEAT_COUNT_W + 1;
  localparam int unsigned CPL_LEVEL_W = $clog2(CPL_DEPTH + 1);

  logic                                        sweeping;
  logic                                        sweep_end;
  logic    [  SWEEP_ROW_W-1:0]                 sweep_count;
  logic                                        pending;
  logic                                        take;
  logic    [CMD_MAX_BEATS-1:0][CMD_BEAT_W-1:0] beats;
  logic    [       FILL_W-1:0]                 beat_count;
  logic                                        buffer_busy;
  cmd_t                                        decoded;
  status_e                                     refusal;
  logic                                        to_route;
  logic                                        to_acl;
  logic                                        dispatch_busy;
  logic                                        cpl_room;
  logic                                        cpl_push;
  cpl_t                                        cpl;
  family_e                                     cpl_family;

  // Only the bound checker reads the queue level
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [  CPL_LEVEL_W-1:0]                 cpl_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot arbiter and sweep
  fhd_ctl_slot #(
      .ROWS(SWEEP_LENGTH)
  ) u_slot (
      .clk(clk),
      .rst_n(rst_n),
      .slot(slot),
      .key_ready(key_ready),
      .sweeping(sweeping),
      .sweep_end(sweep_end),
      .sweep_count(sweep_count)
  );

  // Command intake
  fhd_ctl_cmdbuf #(
      .BUFFERS(CMD_BUFFERS)
  ) u_cmdbuf (
      .clk(clk),
      .rst_n(rst_n),
      .enable(!sweeping),
      .s_cmd_tvalid(s_cmd_tvalid),
      .s_cmd_tready(s_cmd_tready),
      .s_cmd_tdata(s_cmd_tdata),
      .s_cmd_tlast(s_cmd_tlast),
      .take(take),
      .pending(pending),
      .beats(beats),
      .count(beat_count),
      .busy(buffer_busy)
  );

  fhd_ctl_decode u_decode (
      .beats(beats),
      .count(beat_count),
      .cmd(decoded),
      .status(refusal),
      .to_route(to_route),
      .to_acl(to_acl)
  );

  // Dispatch to the engines
  fhd_ctl_disp u_disp (
      .clk(clk),
      .rst_n(rst_n),
      .pending(pending),
      .decoded(decoded),
      .refusal(refusal),
      .to_route(to_route),
      .to_acl(to_acl),
      .take(take),
      .cpl_room(cpl_room),
      .cpl_push(cpl_push),
      .cpl(cpl),
      .cpl_family(cpl_family),
      .busy(dispatch_busy),
      .route_cmd(route_cmd),
      .acl_cmd(acl_cmd)
  );

  // Completion output
  fhd_ctl_cplq #(
      .DEPTH(CPL_DEPTH)
  ) u_cplq (
      .clk(clk),
      .rst_n(rst_n),
      .push(cpl_push),
      .push_data(cpl),
      .room(cpl_room),
      .level(cpl_level),
      .m_cpl_tvalid(m_cpl_tvalid),
      .m_cpl_tready(m_cpl_tready),
      .m_cpl_tdata(m_cpl_tdata),
      .m_cpl_tlast(m_cpl_tlast)
  );

  // Register file
  fhd_ctl_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .sweeping(sweeping),
      .sweep_end(sweep_end),
      .sweep_count(sweep_count),
      .busy(buffer_busy || dispatch_busy),
      .key_accept(key_valid && key_ready),
      .cpl_push(cpl_push),
      .cpl(cpl),
      .cpl_family(cpl_family),
      .stat(stat)
  );

endmodule

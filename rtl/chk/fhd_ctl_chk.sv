// Control unit checker

module fhd_ctl_chk
  import fhd_pkg::*;
#(
    parameter int unsigned CPL_DEPTH = 8,
    localparam int unsigned CPL_LEVEL_W = $clog2(CPL_DEPTH + 1),
    localparam int unsigned FENCE_W = $clog2(PUBLISH_FENCE + 1),
    localparam int unsigned TRACK_DEPTH = 16,
    localparam int unsigned TRACK_INDEX_W = $clog2(TRACK_DEPTH),
    localparam int unsigned TRACK_COUNT_W = $clog2(TRACK_DEPTH + 1),
    localparam int unsigned CPL_WAIT_LIMIT = 65536,
    localparam int unsigned CPL_WAIT_W = $clog2(CPL_WAIT_LIMIT + 1)
) (
    input logic clk,
    input logic rst_n,

    // Lookup admission and slot broadcast
    input logic                   key_ready,
    input logic [    PHASE_W-1:0] phase,
    input logic                   sweep,
    input logic [SWEEP_ROW_W-1:0] sweep_row,

    // Streams
    input logic                  s_cmd_tvalid,
    input logic                  s_cmd_tready,
    input logic [CMD_BEAT_W-1:0] s_cmd_tdata,
    input logic                  s_cmd_tlast,
    input logic                  m_cpl_tvalid,
    input logic                  m_cpl_tready,
    input logic [CMD_BEAT_W-1:0] m_cpl_tdata,
    input logic                  m_cpl_tlast,

    // Register access
    input logic                    s_axil_awvalid,
    input logic                    s_axil_awready,
    input logic [  REG_ADDR_W-1:0] s_axil_awaddr,
    input logic                    s_axil_wvalid,
    input logic                    s_axil_wready,
    input logic [  REG_DATA_W-1:0] s_axil_wdata,
    input logic [REG_DATA_W/8-1:0] s_axil_wstrb,
    input logic                    s_axil_bvalid,
    input logic                    s_axil_bready,
    input logic [             1:0] s_axil_bresp,
    input logic                    s_axil_arvalid,
    input logic                    s_axil_arready,
    input logic [  REG_ADDR_W-1:0] s_axil_araddr,
    input logic                    s_axil_rvalid,
    input logic                    s_axil_rready,
    input logic [  REG_DATA_W-1:0] s_axil_rdata,
    input logic [             1:0] s_axil_rresp,

    // Engine links
    input logic route_valid,
    input logic route_ready,
    input cmd_t route_cmd,
    input logic route_done,
    input logic route_publish,
    input logic route_fence_open,
    input logic acl_valid,
    input logic acl_ready,
    input cmd_t acl_cmd,
    input logic acl_done,
    input logic acl_publish,
    input logic acl_fence_open,

    // Internal state
    input logic                   cpl_push,
    input logic [CPL_LEVEL_W-1:0] cpl_level
);

  logic in_flight;
  logic publish;
  logic [FENCE_W-1:0] since_publish;
  logic issue;
  logic done;

  assign issue = (route_valid && route_ready) || (acl_valid && acl_ready);
  assign done  = route_done || acl_done;

  // Track the command an engine holds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 1'b0;
    end else if (issue) begin
      in_flight <= 1'b1;
    end else if (done) begin
      in_flight <= 1'b0;
    end
  end

  // Time publishing writes independently of the unit
  assign publish = route_publish || acl_publish;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_publish <= FENCE_W'(PUBLISH_FENCE);
    end else if (publish) begin
      since_publish <= FENCE_W'(1);
    end else if (since_publish != FENCE_W'(PUBLISH_FENCE)) begin
      since_publish <= since_publish + 1'b1;
    end
  end

  // Reset holds every ready low
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |->
      !key_ready && !s_cmd_tready && !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // Lookups stay out of the gap and the sweep
  a_key_gap :
  assert property (@(posedge clk) disable iff (!rst_n) key_ready |-> (phase != GAP_PHASE) && !sweep);

  a_sweep_step :
  assert property (@(posedge clk) disable iff (!rst_n) sweep && $past(
      sweep
  ) && $past(
      rst_n
  ) |-> sweep_row == $past(
      sweep_row
  ) + 1'b1);

  a_sweep_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) sweep |-> !s_cmd_tready);

  // Stream handshakes hold until taken
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cmd_tvalid && !s_cmd_tready |=>
      s_cmd_tvalid && $stable(
      s_cmd_tdata
  ) && $stable(
      s_cmd_tlast
  ));

  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cpl_tvalid && !m_cpl_tready |=>
      m_cpl_tvalid && $stable(
      m_cpl_tdata
  ) && $stable(
      m_cpl_tlast
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Completion queue bounds
  a_cpl_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_push |-> cpl_level < CPL_LEVEL_W'(CPL_DEPTH));

  a_cpl_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) m_cpl_tvalid |-> cpl_level != '0);

  a_cpl_level :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_level <= CPL_LEVEL_W'(CPL_DEPTH));

  // Engine commands hold until taken
  a_route_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      route_valid && !route_ready |=> route_valid && $stable(
      route_cmd
  ));

  a_acl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      acl_valid && !acl_ready |=> acl_valid && $stable(
      acl_cmd
  ));

  // One command in flight
  a_one_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !(route_valid && acl_valid));

  a_issue_idle :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !in_flight);

  a_done_owner :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> in_flight);

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(route_done && acl_done));

  a_valid_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (route_valid || acl_valid) |-> !in_flight);

  // Publishing writes keep the fence
  a_one_publish :
  assert property (@(posedge clk) disable iff (!rst_n) !(route_publish && acl_publish));

  a_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
      publish |-> since_publish == FENCE_W'(PUBLISH_FENCE));

  a_fence_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      route_fence_open == (since_publish == FENCE_W'(PUBLISH_FENCE)) &&
      acl_fence_open == route_fence_open);

  // Keep the opcode and tag of every accepted command until its completion leaves
  localparam int unsigned HEAD_W = $bits(opcode_e) + TAG_W;

  logic                                 cmd_beat;
  logic                                 cmd_accept;
  logic                                 cpl_take;
  logic                                 cmd_first_q;
  logic [       HEAD_W-1:0]             cmd_head_q;
  logic [       HEAD_W-1:0]             cmd_head;
  logic [  TRACK_DEPTH-1:0][HEAD_W-1:0] track_q;
  logic [TRACK_INDEX_W-1:0]             track_read_q;
  logic [TRACK_INDEX_W-1:0]             track_write_q;
  logic [TRACK_COUNT_W-1:0]             track_count_q;
  logic [   CPL_WAIT_W-1:0]             oldest_wait_q;

  assign cmd_beat   = s_cmd_tvalid && s_cmd_tready;
  assign cmd_accept = cmd_beat && s_cmd_tlast;
  assign cpl_take   = m_cpl_tvalid && m_cpl_tready && m_cpl_tlast;
  assign cmd_head   = cmd_first_q ? s_cmd_tdata[HEAD_W-1:0] : cmd_head_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_first_q   <= 1'b1;
      track_read_q  <= '0;
      track_write_q <= '0;
      track_count_q <= '0;
    end else begin
      if (cmd_beat) begin
        cmd_first_q <= s_cmd_tlast;
      end
      if (cmd_accept) begin
        track_write_q <= track_write_q + 1'b1;
      end
      if (cpl_take) begin
        track_read_q <= track_read_q + 1'b1;
      end
      track_count_q <= track_count_q + TRACK_COUNT_W'(cmd_accept) - TRACK_COUNT_W'(cpl_take);
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_beat && cmd_first_q) begin
      cmd_head_q <= s_cmd_tdata[HEAD_W-1:0];
    end
    if (cmd_accept) begin
      track_q[track_write_q] <= cmd_head;
    end
  end

  // Count cycles without a completion while commands wait and the stream is not held off
  always_ff @(posedge clk) begin
    if (!rst_n || cpl_take || (track_count_q == '0)) begin
      oldest_wait_q <= '0;
    end else if (!(m_cpl_tvalid && !m_cpl_tready) && (oldest_wait_q != CPL_WAIT_W'(CPL_WAIT_LIMIT)))
    begin
      oldest_wait_q <= oldest_wait_q + 1'b1;
    end
  end

  // Every accepted command completes exactly once, in acceptance order
  a_cpl_has_command :
  assert property (@(posedge clk) !rst_n || !cpl_take || (track_count_q != '0));

  a_cpl_in_order :
  assert property (@(posedge clk)
      !rst_n || !cpl_take || (m_cpl_tdata[HEAD_W-1:0] == track_q[track_read_q]));

  a_cpl_track_room :
  assert property (@(posedge clk)
      !rst_n || !cmd_accept || cpl_take || (track_count_q != TRACK_COUNT_W'(TRACK_DEPTH)));

  a_cpl_completes :
  assert property (@(posedge clk) !rst_n || (oldest_wait_q != CPL_WAIT_W'(CPL_WAIT_LIMIT)));

endmodule

bind fhd_ctl fhd_ctl_chk #(
    .CPL_DEPTH(CPL_DEPTH)
) u_fhd_ctl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .key_ready(key_ready),
    .phase(slot.phase),
    .sweep(slot.sweep),
    .sweep_row(slot.sweep_row),
    .s_cmd_tvalid(s_cmd_tvalid),
    .s_cmd_tready(s_cmd_tready),
    .s_cmd_tdata(s_cmd_tdata),
    .s_cmd_tlast(s_cmd_tlast),
    .m_cpl_tvalid(m_cpl_tvalid),
    .m_cpl_tready(m_cpl_tready),
    .m_cpl_tdata(m_cpl_tdata),
    .m_cpl_tlast(m_cpl_tlast),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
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
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .route_valid(route_cmd.valid),
    .route_ready(route_cmd.ready),
    .route_cmd(route_cmd.cmd),
    .route_done(route_cmd.done),
    .route_publish(route_cmd.publish),
    .route_fence_open(route_cmd.fence_open),
    .acl_valid(acl_cmd.valid),
    .acl_ready(acl_cmd.ready),
    .acl_cmd(acl_cmd.cmd),
    .acl_done(acl_cmd.done),
    .acl_publish(acl_cmd.publish),
    .acl_fence_open(acl_cmd.fence_open),
    .cpl_push(cpl_push),
    .cpl_level(cpl_level)
);

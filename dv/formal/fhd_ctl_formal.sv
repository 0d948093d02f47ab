// Command completion order proof harness

module fhd_ctl_formal
  import fhd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  key_valid,
    input logic                  s_cmd_tvalid,
    input logic [CMD_BEAT_W-1:0] s_cmd_tdata,
    input logic                  s_cmd_tlast,
    input logic                  m_cpl_tready,
    input logic                  route_done,
    input status_e               route_status,
    input logic [  DETAIL_W-1:0] route_detail,
    input logic                  route_publish,
    input logic                  acl_done,
    input status_e               acl_status,
    input logic [  DETAIL_W-1:0] acl_detail,
    input logic                  acl_publish,
    input logic [           2:0] pick
);

  localparam int unsigned INDEX_W = 3;
  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned ENGINE_LIMIT = 4;
  localparam int unsigned PROGRESS_LIMIT = 48;
  localparam int unsigned STALL_W = 6;
  localparam int unsigned BUSY_W = 3;
  localparam logic [INDEX_W-1:0] LAST_INDEX = '1;
  localparam int unsigned FENCE_W = $clog2(PUBLISH_FENCE + 1);

  fhd_slot_if slot ();
  fhd_cmd_if route_cmd ();
  fhd_cmd_if acl_cmd ();
  fhd_stat_if stat ();

  logic                  key_ready;
  logic                  s_cmd_tready;
  logic                  m_cpl_tvalid;
  logic [CMD_BEAT_W-1:0] m_cpl_tdata;
  logic                  m_cpl_tlast;
  logic                  axil_awready;
  logic                  axil_wready;
  logic                  axil_bvalid;
  logic [           1:0] axil_bresp;
  logic                  axil_arready;
  logic                  axil_rvalid;
  logic [REG_DATA_W-1:0] axil_rdata;
  logic [           1:0] axil_rresp;
  logic                  irq;

  logic                  past_valid = 1'b0;
  logic [   INDEX_W-1:0] chosen;
  logic                  beat_take;
  logic                  packet_end;
  logic                  first_beat;
  logic                  cpl_take;
  logic [   INDEX_W-1:0] packet_index;
  logic [   INDEX_W-1:0] cpl_index;
  logic [   LEVEL_W-1:0] outstanding;
  logic                  chosen_seen;
  logic [     TAG_W-1:0] chosen_tag;
  logic [   STALL_W-1:0] stall;
  logic                  route_busy;
  logic                  acl_busy;
  logic [    BUSY_W-1:0] route_age;
  logic [    BUSY_W-1:0] acl_age;
  logic                  publish;
  logic [   FENCE_W-1:0] since_publish;

  // Shorten the reset sweep, which no property depends on, so the proof need not run through it
  fhd_ctl #(
      .SWEEP_LENGTH(16)
  ) u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .key_valid(key_valid),
      .key_ready(key_ready),
      .s_cmd_tvalid(s_cmd_tvalid),
      .s_cmd_tready(s_cmd_tready),
      .s_cmd_tdata(s_cmd_tdata),
      .s_cmd_tlast(s_cmd_tlast),
      .m_cpl_tvalid(m_cpl_tvalid),
      .m_cpl_tready(m_cpl_tready),
      .m_cpl_tdata(m_cpl_tdata),
      .m_cpl_tlast(m_cpl_tlast),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(axil_awready),
      .s_axil_awaddr('0),
      .s_axil_awprot('0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(axil_wready),
      .s_axil_wdata('0),
      .s_axil_wstrb('0),
      .s_axil_bvalid(axil_bvalid),
      .s_axil_bready(1'b1),
      .s_axil_bresp(axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(axil_arready),
      .s_axil_araddr('0),
      .s_axil_arprot('0),
      .s_axil_rvalid(axil_rvalid),
      .s_axil_rready(1'b1),
      .s_axil_rdata(axil_rdata),
      .s_axil_rresp(axil_rresp),
      .irq(irq),
      .slot(slot),
      .route_cmd(route_cmd),
      .acl_cmd(acl_cmd),
      .stat(stat)
  );

  assign stat.pool_free  = '0;
  assign stat.stash_used = '0;

  // Drive both engines from free inputs, each taking a command whenever it is idle
  assign route_cmd.ready   = !route_busy;
  assign route_cmd.done    = route_done && route_busy;
  assign route_cmd.status  = route_status;
  assign route_cmd.detail  = route_detail;
  assign route_cmd.publish = route_publish && route_busy && route_cmd.fence_open;
  assign acl_cmd.ready     = !acl_busy;
  assign acl_cmd.done      = acl_done && acl_busy;
  assign acl_cmd.status    = acl_status;
  assign acl_cmd.detail    = acl_detail;
  assign acl_cmd.publish   = acl_publish && acl_busy && acl_cmd.fence_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      route_busy <= 1'b0;
      acl_busy   <= 1'b0;
      route_age  <= '0;
      acl_age    <= '0;
    end else begin
      route_busy <= (route_busy && !route_cmd.done) || (route_cmd.valid && route_cmd.ready);
      acl_busy   <= (acl_busy && !acl_cmd.done) || (acl_cmd.valid && acl_cmd.ready);
      route_age  <= route_busy && !route_cmd.done ? route_age + 1'b1 : '0;
      acl_age    <= acl_busy && !acl_cmd.done ? acl_age + 1'b1 : '0;
    end
  end

  // Start in reset and pick one command to follow
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    if (!past_valid) begin
      chosen <= pick;
    end
  end

  always_comb begin
    if (!past_valid) begin
      assume (!rst_n);
    end
  end

  // Keep stream beats stable until taken
  always_ff @(posedge clk) begin
    if (past_valid && $past(rst_n) && rst_n && $past(s_cmd_tvalid && !s_cmd_tready)) begin
      assume (s_cmd_tvalid && s_cmd_tdata == $past(s_cmd_tdata) && s_cmd_tlast == $past(s_cmd_tlast));
    end
  end

  // Let engines finish and the completion sink take beats within a bound
  always_comb begin
    assume (route_age < BUSY_W'(ENGINE_LIMIT) || route_done);
    assume (acl_age < BUSY_W'(ENGINE_LIMIT) || acl_done);
    assume (m_cpl_tready);
  end

  // Count packets and completions
  assign beat_take  = s_cmd_tvalid && s_cmd_tready;
  assign packet_end = beat_take && s_cmd_tlast;
  assign cpl_take   = m_cpl_tvalid && m_cpl_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_beat   <= 1'b1;
      packet_index <= '0;
      cpl_index    <= '0;
      outstanding  <= '0;
      chosen_seen  <= 1'b0;
      stall        <= '0;
    end else begin
      if (beat_take) begin
        first_beat <= s_cmd_tlast;
      end
      if (beat_take && first_beat && packet_index == chosen) begin
        chosen_seen <= 1'b1;
        chosen_tag  <= s_cmd_tdata[15:8];
      end
      if (packet_end && packet_index != LAST_INDEX) begin
        packet_index <= packet_index + 1'b1;
      end
      if (cpl_take && cpl_index != LAST_INDEX) begin
        cpl_index <= cpl_index + 1'b1;
      end
      outstanding <= outstanding + LEVEL_W'(packet_end) - LEVEL_W'(cpl_take);
      stall <= (outstanding == '0 || cpl_take) ? '0 : stall + 1'b1;
    end
  end

  // Time publishing writes from the engines
  assign publish = route_cmd.publish || acl_cmd.publish;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_publish <= FENCE_W'(PUBLISH_FENCE);
    end else if (publish) begin
      since_publish <= FENCE_W'(1);
    end else if (since_publish != FENCE_W'(PUBLISH_FENCE)) begin
      since_publish <= since_publish + 1'b1;
    end
  end

  // Keep publishing writes of successive commands a fence apart, given engines that publish
  // only while the fence is open
  a_fence :
  assert property (@(posedge clk) !rst_n || !publish || since_publish == FENCE_W'(PUBLISH_FENCE));

  // Never complete a command that was not received
  a_no_extra :
  assert property (@(posedge clk) !rst_n || !cpl_take || outstanding != '0);

  // Complete the chosen command with its own tag, in arrival order
  a_in_order :
  assert property (@(posedge clk) !rst_n || !cpl_take || cpl_index != chosen || chosen == LAST_INDEX
      || (chosen_seen && m_cpl_tdata[15:8] == chosen_tag));

  // Complete every received command within the bound
  a_progress :
  assert property (@(posedge clk) !rst_n || stall < STALL_W'(PROGRESS_LIMIT));

endmodule

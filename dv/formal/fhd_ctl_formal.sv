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
    input logic                  follow
);

  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned ENGINE_LIMIT = 4;
  localparam int unsigned PROGRESS_LIMIT = 48;
  localparam int unsigned HOLD_LIMIT = 16;
  localparam int unsigned FAIR_LIMIT = PROGRESS_LIMIT + HOLD_LIMIT;
  localparam int unsigned WAIT_W = 7;
  localparam int unsigned HOLD_W = 5;
  localparam int unsigned AGE_W = 3;
  localparam int unsigned HEAD_W = $bits(opcode_e) + TAG_W;
  localparam int unsigned CPL_DEPTH = CPL_QUEUE_DEPTH;
  localparam int unsigned CPL_INDEX_W = $clog2(CPL_DEPTH);
  localparam int unsigned CPL_LEVEL_W = $clog2(CPL_DEPTH + 1);
  localparam int unsigned FILL_W = BEAT_COUNT_W + 1;
  localparam int unsigned FENCE_W = $clog2(PUBLISH_FENCE + 1);
  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  typedef enum logic [1:0] {
    FOLLOW_IDLE,
    FOLLOW_RECEIVE,
    FOLLOW_WAIT
  } follow_e;

  fhd_slot_if slot ();
  fhd_cmd_if route_cmd ();
  fhd_cmd_if acl_cmd ();
  fhd_stat_if stat ();

  logic                   key_ready;
  logic                   s_cmd_tready;
  logic                   m_cpl_tvalid;
  logic [ CMD_BEAT_W-1:0] m_cpl_tdata;
  logic                   m_cpl_tlast;
  logic                   axil_awready;
  logic                   axil_wready;
  logic                   axil_bvalid;
  logic [            1:0] axil_bresp;
  logic                   axil_arready;
  logic                   axil_rvalid;
  logic [ REG_DATA_W-1:0] axil_rdata;
  logic [            1:0] axil_rresp;
  logic                   irq;

  logic                   past_valid = 1'b0;
  logic                   beat_take;
  logic                   packet_end;
  logic                   first_beat;
  logic                   cpl_take;
  logic                   cpl_hold;
  logic [    LEVEL_W-1:0] outstanding;
  follow_e                follow_state;
  logic [     HEAD_W-1:0] followed_head;
  logic [    LEVEL_W-1:0] ahead;
  logic [     WAIT_W-1:0] stall;
  logic [     WAIT_W-1:0] idle_wait;
  logic [     HOLD_W-1:0] hold;
  logic                   sink_fair;
  logic                   engines_fair;
  logic                   route_busy;
  logic                   acl_busy;
  logic [      AGE_W-1:0] route_age;
  logic [      AGE_W-1:0] acl_age;
  logic                   publish;
  logic [    FENCE_W-1:0] since_publish;
  logic [CPL_LEVEL_W-1:0] queued;
  logic                   running;
  logic [            1:0] buffered;
  logic [    LEVEL_W-1:0] held;
  logic [    LEVEL_W-1:0] behind;
  logic [     HEAD_W-1:0] followed_copy;
  logic                   unit_consistent;
  logic                   followed_kept;
  logic                   timers_consistent;
  logic                   full_wait;
  logic                   blocked_seen;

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
    end else begin
      route_busy <= (route_busy && !route_cmd.done) || (route_cmd.valid && route_cmd.ready);
      acl_busy   <= (acl_busy && !acl_cmd.done) || (acl_cmd.valid && acl_cmd.ready);
    end
  end

  // Start in reset
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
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

  // Count packets received and not yet completed
  assign beat_take  = s_cmd_tvalid && s_cmd_tready;
  assign packet_end = beat_take && s_cmd_tlast;
  assign cpl_take   = m_cpl_tvalid && m_cpl_tready;
  assign cpl_hold   = m_cpl_tvalid && !m_cpl_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_beat  <= 1'b1;
      outstanding <= '0;
    end else begin
      if (beat_take) begin
        first_beat <= s_cmd_tlast;
      end
      outstanding <= outstanding + LEVEL_W'(packet_end) - LEVEL_W'(cpl_take);
    end
  end

  // Follow the packet whose first beat is taken with follow high, and count the completions
  // still due ahead of it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_state <= FOLLOW_IDLE;
      ahead        <= '0;
    end else begin
      case (follow_state)
        FOLLOW_IDLE: begin
          if (beat_take && first_beat && follow) begin
            follow_state  <= s_cmd_tlast ? FOLLOW_WAIT : FOLLOW_RECEIVE;
            followed_head <= s_cmd_tdata[HEAD_W-1:0];
            ahead         <= outstanding - LEVEL_W'(cpl_take);
          end
        end
        FOLLOW_RECEIVE: begin
          if (packet_end) begin
            follow_state <= FOLLOW_WAIT;
          end
          if (cpl_take) begin
            ahead <= ahead - 1'b1;
          end
        end
        default: begin
          if (cpl_take && ahead == '0) begin
            follow_state <= FOLLOW_IDLE;
          end else if (cpl_take) begin
            ahead <= ahead - 1'b1;
          end
        end
      endcase
    end
  end

  // Time waits for a completion, over all cycles and over the cycles the sink does not hold off
  always_ff @(posedge clk) begin
    if (!rst_n || outstanding == '0 || cpl_take) begin
      stall     <= '0;
      idle_wait <= '0;
    end else begin
      if (stall != WAIT_MAX) begin
        stall <= stall + 1'b1;
      end
      if (!cpl_hold && idle_wait != WAIT_MAX) begin
        idle_wait <= idle_wait + 1'b1;
      end
    end
  end

  // Clear sink_fair once the sink holds one completion off for more than HOLD_LIMIT cycles.
  // Progress is asserted only while the sink has been fair, and nothing is assumed of it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold      <= '0;
      sink_fair <= 1'b1;
    end else if (!cpl_hold) begin
      hold <= '0;
    end else if (hold != HOLD_W'(HOLD_LIMIT)) begin
      hold <= hold + 1'b1;
    end else begin
      sink_fair <= 1'b0;
    end
  end

  // Clear engines_fair once an engine runs past ENGINE_LIMIT cycles without finishing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      route_age    <= '0;
      acl_age      <= '0;
      engines_fair <= 1'b1;
    end else begin
      if (!route_busy || route_cmd.done) begin
        route_age <= '0;
      end else if (route_age != AGE_MAX) begin
        route_age <= route_age + 1'b1;
      end
      if (!acl_busy || acl_cmd.done) begin
        acl_age <= '0;
      end else if (acl_age != AGE_MAX) begin
        acl_age <= acl_age + 1'b1;
      end
      if ((route_age == AGE_W'(ENGINE_LIMIT) && !route_cmd.done)
          || (acl_age == AGE_W'(ENGINE_LIMIT) && !acl_cmd.done)) begin
        engines_fair <= 1'b0;
      end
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

  // Locate the followed command inside the unit. Commands wait, oldest first, in the completion
  // queue from its read index, in the dispatcher, in the full command buffers from the read
  // buffer, and last in the buffer being filled. The two invariants below name the unit's
  // internal registers, so that k-induction closes in a few steps. They are lemmas of this
  // proof only and have no twin in the bound checker.
  assign queued   = u_ctl.cpl_level;
  assign running  = u_ctl.dispatch_busy;
  assign buffered = 2'(u_ctl.u_cmdbuf.full[0]) + 2'(u_ctl.u_cmdbuf.full[1]);
  assign held     = LEVEL_W'(queued) + LEVEL_W'(running) + LEVEL_W'(buffered);
  assign behind   = ahead - LEVEL_W'(queued) - LEVEL_W'(running);

  always_comb begin
    if (follow_state == FOLLOW_RECEIVE) begin
      followed_copy = u_ctl.u_cmdbuf.store_beats[u_ctl.u_cmdbuf.fill_select][0][HEAD_W-1:0];
    end else if (ahead < LEVEL_W'(queued)) begin
      followed_copy = u_ctl.u_cplq.entries[
          CPL_INDEX_W'(u_ctl.u_cplq.read_index + ahead[CPL_INDEX_W-1:0])][HEAD_W-1:0];
    end else if (running && ahead == LEVEL_W'(queued)) begin
      followed_copy = {u_ctl.u_disp.current.tag, u_ctl.u_disp.current.opcode};
    end else begin
      followed_copy = u_ctl.u_cmdbuf.store_beats[
          u_ctl.u_cmdbuf.read_select ^ behind[0]][0][HEAD_W-1:0];
    end
  end

  assign unit_consistent = (outstanding == held) && (queued <= CPL_LEVEL_W'(CPL_DEPTH))
      && (!running || queued != CPL_LEVEL_W'(CPL_DEPTH))
      && (u_ctl.u_cplq.write_index == CPL_INDEX_W'(u_ctl.u_cplq.read_index + CPL_INDEX_W'(queued)))
      && (u_ctl.u_cmdbuf.fill_select == (u_ctl.u_cmdbuf.read_select ^ buffered[0]))
      && (buffered == 2'd0 || u_ctl.u_cmdbuf.full[u_ctl.u_cmdbuf.read_select])
      && (first_beat == (u_ctl.u_cmdbuf.fill_count == '0))
      && (u_ctl.u_cmdbuf.fill_count <= FILL_W'(CMD_MAX_BEATS + 1));

  assign followed_kept = (follow_state == FOLLOW_IDLE)
      || (follow_state == FOLLOW_WAIT && ahead < held && followed_copy == followed_head)
      || (follow_state == FOLLOW_RECEIVE && ahead == held && buffered != 2'd2
          && !first_beat && followed_copy == followed_head);

  a_follow_track :
  assert property (@(posedge clk) !rst_n || (unit_consistent && followed_kept));

  // Tie the engine models and the harness timers to the dispatcher and its fence counter
  assign timers_consistent = (since_publish == u_ctl.u_disp.fence_count)
      && ((route_busy || acl_busy) == (running && !route_cmd.valid && !acl_cmd.valid))
      && (!route_busy || u_ctl.u_disp.on_route) && (!acl_busy || !u_ctl.u_disp.on_route)
      && (route_busy || route_age == '0) && (acl_busy || acl_age == '0)
      && (!engines_fair || (route_age <= AGE_W'(ENGINE_LIMIT) && acl_age <= AGE_W'(ENGINE_LIMIT)))
      && (hold == '0 || queued != '0) && (hold <= HOLD_W'(HOLD_LIMIT))
      && (!engines_fair || !sink_fair || stall == idle_wait + WAIT_W'(hold));

  a_timer_track :
  assert property (@(posedge clk) !rst_n || timers_consistent);

  // Keep publishing writes of successive commands a fence apart, given engines that publish
  // only while the fence is open
  a_fence :
  assert property (@(posedge clk) !rst_n || !publish || since_publish == FENCE_W'(PUBLISH_FENCE));

  // Never complete a command that was not received
  a_no_extra :
  assert property (@(posedge clk) !rst_n || !cpl_take || outstanding != '0);

  // Complete the followed command with its own opcode and tag, after every earlier one
  a_in_order :
  assert property (@(posedge clk) !rst_n || !cpl_take || follow_state == FOLLOW_IDLE
      || ahead != '0 || (follow_state == FOLLOW_WAIT && m_cpl_tdata[HEAD_W-1:0] == followed_head));

  // Hold a completion beat steady while the sink holds it off
  a_cpl_stable :
  assert property (@(posedge clk) !past_valid || !$past(rst_n) || !rst_n || !$past(cpl_hold)
      || (m_cpl_tvalid && m_cpl_tdata == $past(m_cpl_tdata)));

  // Keep the completion stream busy while commands wait, except while the sink holds it off
  a_progress :
  assert property (@(posedge clk) !rst_n || !engines_fair || idle_wait < WAIT_W'(PROGRESS_LIMIT));

  // Complete the next command within the fair bound while the sink has been fair
  a_progress_fair :
  assert property (@(posedge clk) !rst_n || !engines_fair || !sink_fair
      || stall < WAIT_W'(FAIR_LIMIT));

  // Reach a full completion queue with the dispatcher waiting for room and both command
  // buffers full behind it
  assign full_wait = (queued == CPL_LEVEL_W'(CPL_DEPTH)) && u_ctl.pending && !u_ctl.cpl_room
      && !running && (&u_ctl.u_cmdbuf.full) && !s_cmd_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked_seen <= 1'b0;
    end else if (full_wait && follow_state == FOLLOW_WAIT && ahead == LEVEL_W'(CPL_DEPTH)) begin
      blocked_seen <= 1'b1;
    end
  end

  c_full_wait :
  cover property (@(posedge clk) rst_n && full_wait);

  // Complete a followed command that waited in a command buffer behind the full queue
  c_blocked_completes :
  cover property (@(posedge clk) rst_n && blocked_seen && cpl_take && follow_state == FOLLOW_WAIT
      && ahead == '0);

endmodule

// ACL update engine unit testbench

module fhd_aupd_tb;
  import fhd_pkg::*;
  import fhd_aupd_test_pkg::*;

  logic clk;
  logic rst_n;

  fhd_aupd_tb_if tb ();
  fhd_slot_if slot ();
  fhd_cmd_if acl_cmd ();
  fhd_cfg_if cfg ();
  fhd_stash_if stash ();
  fhd_stat_if stat ();
  fhd_bank_if #(
      .ADDR_W(ACL_INDEX_W),
      .DATA_W(ACL_ROW_W)
  ) acl_port[ACL_BANKS] ();
  fhd_bank_if #(
      .ADDR_W(HOST_INDEX_W),
      .DATA_W(HOST_ROW_W)
  ) host_port[HOST_WAYS] ();

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  assign tb.clk = clk;
  assign rst_n  = tb.rst_n;

  always @(posedge clk) begin
    tb.cycle <= tb.cycle + 1;
  end

  // Slot phase and reset sweep, as the controller drives them
  logic [PHASE_W-1:0] phase_q;
  logic sweep_q;
  logic [SWEEP_ROW_W-1:0] sweep_row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= '0;
      sweep_q <= 1'b1;
      sweep_row_q <= '0;
    end else begin
      phase_q <= (phase_q == PHASE_W'(SLOT_PERIOD - 1)) ? '0 : phase_q + 1'b1;
      if (sweep_q) begin
        sweep_q <= (sweep_row_q != SWEEP_ROW_W'(SWEEP_ROWS - 1));
        sweep_row_q <= sweep_row_q + 1'b1;
      end
    end
  end

  assign slot.phase = phase_q;
  assign slot.sweep = sweep_q;
  assign slot.sweep_row = sweep_row_q;
  assign tb.phase = phase_q;
  assign tb.sweep = sweep_q;

  // Command port and publication fence
  int unsigned since_publish_q;

  assign acl_cmd.valid = tb.cmd_valid;
  assign acl_cmd.cmd = tb.cmd;
  assign tb.cmd_ready = acl_cmd.ready;
  assign tb.cmd_done = acl_cmd.done;
  assign tb.status = acl_cmd.status;
  assign tb.detail = acl_cmd.detail;
  assign tb.publish = acl_cmd.publish;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_publish_q <= PUBLISH_FENCE;
    end else if (acl_cmd.publish) begin
      since_publish_q  <= 1;
      tb.publish_count <= tb.publish_count + 1;
      tb.publish_cycle <= tb.cycle;
    end else if (since_publish_q < PUBLISH_FENCE) begin
      since_publish_q <= since_publish_q + 1;
    end
  end

  assign acl_cmd.fence_open = (since_publish_q >= PUBLISH_FENCE);

  // Configuration holder
  tuple_cfg_t [ACL_TUPLES-1:0] tuples_q;
  range_cfg_t [RANGES-1:0] ranges_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tuples_q <= '0;
      ranges_q <= '0;
    end else begin
      if (cfg.tuple_we) begin
        tuples_q[cfg.tuple_index] <= cfg.tuple_value;
      end
      if (cfg.range_we) begin
        ranges_q[cfg.range_index] <= cfg.range_value;
      end
    end
  end

  assign cfg.tuples = tuples_q;
  assign cfg.ranges = ranges_q;
  assign tb.tuples  = tuples_q;
  assign tb.ranges  = ranges_q;

  // Stash flops, written in the ACL update cycle
  stash_entry_t [STASH_ENTRIES-1:0] stash_q;

  assign stash.wr_ack = stash.wr_req && (slot.phase == TABLE_PHASE) && !slot.sweep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < STASH_ENTRIES; i++) begin
        stash_q[i].valid <= 1'b0;
      end
    end else if (stash.wr_ack) begin
      stash_q[stash.wr_index] <= stash.wr_entry;
    end
  end

  assign stash.entries = stash_q;

  // Answer stash reads in the next cycle, as the stash does
  logic      stash_read_valid_q;
  acl_rule_t stash_read_rule_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_read_valid_q <= 1'b0;
    end else begin
      stash_read_valid_q <= stash.rd_req;
    end
    if (stash.rd_req) begin
      stash_read_rule_q <= stash_q[stash.rd_index].rule;
    end
  end

  assign stash.rd_valid = stash_read_valid_q;
  assign stash.rd_rule = stash_read_rule_q;
  assign tb.stash = stash_q;
  assign tb.stash_used = stat.stash_used;

  // Table banks, read back and disturbed by background lookups on the lookup port
  logic noise_en;
  logic [HOST_INDEX_W-1:0] noise_addr;
  logic acl_lookup_en;
  logic [ACL_WAYS-1:0][ACL_INDEX_W-1:0] acl_lookup_addr;
  logic host_lookup_en;
  logic [HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_lookup_addr;

  assign acl_lookup_en  = tb.peek_acl_en || noise_en;
  assign host_lookup_en = tb.peek_host_en || noise_en;

  for (genvar w = 0; w < ACL_WAYS; w++) begin : g_lookup_addr
    assign acl_lookup_addr[w] = tb.peek_acl_en ? tb.peek_acl_addr[w] :
        ACL_INDEX_W'(noise_addr % ACL_ROWS);
    assign host_lookup_addr[w] = tb.peek_host_en ? tb.peek_host_addr[w] : noise_addr;
  end

  always @(negedge clk) begin
    noise_en   <= ($urandom_range(2) == 0) && (slot.phase != TABLE_PHASE);
    noise_addr <= HOST_INDEX_W'($urandom_range(HOST_ROWS - 1));
  end

  for (genvar b = 0; b < ACL_BANKS; b++) begin : g_acl_bank
    fhd_bank #(
        .ROWS(ACL_ROWS),
        .WIDTH(ACL_ROW_W),
        .PORT_ADDR_W(ACL_INDEX_W),
        .OFFSET(OFS_PROBE),
        .LATENCY(LAT_ACL),
        .SWEPT(1'b1),
        .SEED(100 + b)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .slot(slot),
        .lookup_en(acl_lookup_en),
        .lookup_addr(acl_lookup_addr[b%ACL_WAYS]),
        .rdata(tb.acl_rdata[b]),
        .port(acl_port[b])
    );

    assign tb.acl_write[b] = acl_port[b].req && acl_port[b].we && acl_port[b].ack;
    assign tb.acl_write_addr[b] = acl_port[b].addr;
    assign tb.acl_write_data[b] = acl_port[b].wdata;
  end

  for (genvar w = 0; w < HOST_WAYS; w++) begin : g_host_bank
    fhd_bank #(
        .ROWS(HOST_ROWS),
        .WIDTH(HOST_ROW_W),
        .PORT_ADDR_W(HOST_INDEX_W),
        .OFFSET(OFS_PROBE),
        .LATENCY(LAT_HOST),
        .SWEPT(1'b1),
        .SEED(200 + w)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .slot(slot),
        .lookup_en(host_lookup_en),
        .lookup_addr(host_lookup_addr[w]),
        .rdata(tb.host_rdata[w]),
        .port(host_port[w])
    );

    assign tb.host_write[w] = host_port[w].req && host_port[w].we && host_port[w].ack;
    assign tb.host_write_addr[w] = host_port[w].addr;
    assign tb.host_write_data[w] = host_port[w].wdata;
  end

  fhd_aupd u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(acl_cmd),
      .cfg(cfg),
      .acl_port(acl_port),
      .host_port(host_port),
      .stash(stash),
      .stat(stat)
  );

  // Run the test
  initial begin
    fhd_aupd_test test;
    tb.cycle = 0;
    tb.publish_count = 0;
    tb.publish_cycle = 0;
    test = new(tb);
    test.run();
    $finish;
  end

endmodule

// Control and status registers

module fhd_ctl_regs
  import fhd_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

    // Events and state
    input logic                             sweeping,
    input logic                             sweep_end,
    input logic           [SWEEP_ROW_W-1:0] sweep_count,
    input logic                             busy,
    input logic                             key_accept,
    input logic                             cpl_push,
    input cpl_t                             cpl,
    input family_e                          cpl_family,
          fhd_stat_if.ctl                   stat
);

  typedef enum logic [2:0] {
    AXIL_IDLE,
    AXIL_WADDR,
    AXIL_WRITE,
    AXIL_BRESP,
    AXIL_RADDR,
    AXIL_READ,
    AXIL_RRESP
  } axil_state_e;

  localparam int unsigned WORD_W = REG_ADDR_W - 2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [WORD_W-1:0] POOL_WORD = REG_POOL_FREE[REG_ADDR_W-1:2];

  axil_state_e                     state;
  logic        [       WORD_W-1:0] write_word;
  logic        [   REG_DATA_W-1:0] write_data;
  logic        [ REG_DATA_W/8-1:0] write_strb;
  logic        [       WORD_W-1:0] read_word;
  logic        [   REG_DATA_W-1:0] read_data;
  logic        [   REG_DATA_W-1:0] read_value;
  logic        [       WORD_W-1:0] pool_offset;
  logic                            write_accept;
  logic                            read_accept;
  logic                            write_apply;
  logic                            read_apply;

  logic        [   REG_DATA_W-1:0] scratch;
  logic        [   IRQ_CAUSES-1:0] irq_status;
  logic        [   IRQ_CAUSES-1:0] irq_enable;
  logic        [   IRQ_CAUSES-1:0] irq_set;
  logic        [   IRQ_CAUSES-1:0] irq_clear;
  logic        [   REG_DATA_W-1:0] lookup_low;
  logic        [   REG_DATA_W-1:0] lookup_high;
  logic                            lookup_carry;
  logic        [   REG_DATA_W-1:0] lookup_snapshot;
  logic        [   REG_DATA_W-1:0] cmd_count;
  logic        [   REG_DATA_W-1:0] cmd_errors;
  logic        [   REG_DATA_W-1:0] routes_v4;
  logic        [   REG_DATA_W-1:0] routes_v6;
  logic        [   REG_DATA_W-1:0] host_routes;
  logic        [   REG_DATA_W-1:0] acl_rules;
  logic        [STASH_COUNT_W-1:0] stash_high;
  logic        [     DETAIL_W-1:0] update_max;
  logic                            clear_stats;
  logic                            irq_level;

  logic                            cpl_ok;
  logic                            cpl_error;
  logic        [     DETAIL_W-1:0] cpl_cycles;
  logic        [     DETAIL_W-1:0] cpl_detail;
  logic                            route_add;
  logic                            route_remove;
  logic                            host_add;
  logic                            host_remove;
  logic                            acl_add;
  logic                            acl_remove;
  logic                            stash_spill;

  // Serve one transaction at a time, writes first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= AXIL_IDLE;
    end else begin
      case (state)
        AXIL_IDLE: begin
          if (s_axil_awvalid && s_axil_wvalid) begin
            state <= AXIL_WADDR;
          end else if (s_axil_arvalid) begin
            state <= AXIL_RADDR;
          end
        end
        AXIL_WADDR: begin
          if (write_accept) begin
            state <= AXIL_WRITE;
          end
        end
        AXIL_WRITE: state <= AXIL_BRESP;
        AXIL_BRESP: begin
          if (s_axil_bready) begin
            state <= AXIL_IDLE;
          end
        end
        AXIL_RADDR: begin
          if (read_accept) begin
            state <= AXIL_READ;
          end
        end
        AXIL_READ: state <= AXIL_RRESP;
        AXIL_RRESP: begin
          if (s_axil_rready) begin
            state <= AXIL_IDLE;
          end
        end
        default: state <= AXIL_IDLE;
      endcase
    end
  end

  // Raise ready from state alone, the cycle after the request is seen
  assign s_axil_awready = rst_n && (state == AXIL_WADDR);
  assign s_axil_wready = rst_n && (state == AXIL_WADDR);
  assign s_axil_arready = rst_n && (state == AXIL_RADDR);
  assign write_accept = s_axil_awready && s_axil_awvalid && s_axil_wvalid;
  assign read_accept = s_axil_arready && s_axil_arvalid;
  assign write_apply = (state == AXIL_WRITE);
  assign read_apply = (state == AXIL_READ);

  // Capture the request
  always_ff @(posedge clk) begin
    if (write_accept) begin
      write_word <= s_axil_awaddr[REG_ADDR_W-1:2];
      write_data <= s_axil_wdata;
      write_strb <= s_axil_wstrb;
    end
    if (read_accept) begin
      read_word <= s_axil_araddr[REG_ADDR_W-1:2];
    end
  end

  assign s_axil_bvalid = rst_n && (state == AXIL_BRESP);
  assign s_axil_bresp = RESP_OKAY;
  assign s_axil_rvalid = rst_n && (state == AXIL_RRESP);
  assign s_axil_rdata = read_data;
  assign s_axil_rresp = RESP_OKAY;

  // Decode completion events
  assign cpl_ok = (cpl.status == ST_OK);
  assign cpl_error = cpl_push && !cpl_ok;
  assign cpl_cycles = cpl.info[DETAIL_W-1:0];
  assign cpl_detail = cpl.info[INFO_W-1:DETAIL_W];
  assign route_add = cpl_push && cpl_ok && (cpl.opcode == OP_ROUTE_INSERT);
  assign route_remove = cpl_push && cpl_ok && (cpl.opcode == OP_ROUTE_DELETE);
  assign host_add = cpl_push && cpl_ok && (cpl.opcode == OP_HOST_INSERT);
  assign host_remove = cpl_push && cpl_ok && (cpl.opcode == OP_HOST_DELETE);
  assign acl_add = cpl_push && cpl_ok && (cpl.opcode == OP_ACL_INSERT);
  assign acl_remove = cpl_push && cpl_ok && (cpl.opcode == OP_ACL_DELETE);
  assign stash_spill = acl_add && cpl_detail[DETAIL_STASH];

  // Apply register writes
  assign clear_stats = write_apply && (write_word == REG_CTRL[REG_ADDR_W-1:2]) && write_data[0];

  always_comb begin
    irq_clear = '0;
    if (write_apply && (write_word == REG_IRQ_STATUS[REG_ADDR_W-1:2])) begin
      irq_clear = write_data[IRQ_CAUSES-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scratch    <= '0;
      irq_enable <= '0;
    end else if (write_apply) begin
      if (write_word == REG_SCRATCH[REG_ADDR_W-1:2]) begin
        for (int unsigned i = 0; i < REG_DATA_W / 8; i++) begin
          if (write_strb[i]) begin
            scratch[i*8+:8] <= write_data[i*8+:8];
          end
        end
      end
      if ((write_word == REG_IRQ_ENABLE[REG_ADDR_W-1:2]) && write_strb[0]) begin
        irq_enable <= write_data[IRQ_CAUSES-1:0];
      end
    end
  end

  assign irq = rst_n && irq_level;

  // Latch interrupt causes, set wins over clear
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_CMD_ERROR] = cpl_error;
    irq_set[IRQ_SWEEP_DONE] = sweep_end;
    irq_set[IRQ_STASH_SPILL] = stash_spill;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_level  <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq_level  <= |(irq_status & irq_enable);
    end
  end

  // Count lookups, a clear dropping the count of its own cycle
  // The high word takes the carry one cycle late to keep every add at 32 bits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_low   <= '0;
      lookup_high  <= '0;
      lookup_carry <= 1'b0;
    end else if (clear_stats) begin
      lookup_low   <= '0;
      lookup_high  <= '0;
      lookup_carry <= 1'b0;
    end else begin
      if (key_accept) begin
        lookup_low <= lookup_low + 1'b1;
      end
      lookup_carry <= key_accept && (lookup_low == '1);
      lookup_high  <= lookup_high + REG_DATA_W'(lookup_carry);
    end
  end

  // Count completions and the longest execution
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_count  <= '0;
      cmd_errors <= '0;
      update_max <= '0;
      stash_high <= '0;
    end else if (clear_stats) begin
      cmd_count  <= '0;
      cmd_errors <= '0;
      update_max <= '0;
      stash_high <= stat.stash_used;
    end else begin
      if (cpl_push) begin
        cmd_count <= cmd_count + 1'b1;
      end
      if (cpl_error) begin
        cmd_errors <= cmd_errors + 1'b1;
      end
      if (cpl_push && (cpl_cycles > update_max)) begin
        update_max <= cpl_cycles;
      end
      if (stat.stash_used > stash_high) begin
        stash_high <= stat.stash_used;
      end
    end
  end

  // Track table occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      routes_v4   <= '0;
      routes_v6   <= '0;
      host_routes <= '0;
      acl_rules   <= '0;
    end else begin
      if (cpl_family == FAMILY_V4) begin
        if (route_add) begin
          routes_v4 <= routes_v4 + 1'b1;
        end else if (route_remove) begin
          routes_v4 <= routes_v4 - 1'b1;
        end
      end else begin
        if (route_add) begin
          routes_v6 <= routes_v6 + 1'b1;
        end else if (route_remove) begin
          routes_v6 <= routes_v6 - 1'b1;
        end
      end
      if (host_add) begin
        host_routes <= host_routes + 1'b1;
      end else if (host_remove) begin
        host_routes <= host_routes - 1'b1;
      end
      if (acl_add) begin
        acl_rules <= acl_rules + 1'b1;
      end else if (acl_remove) begin
        acl_rules <= acl_rules - 1'b1;
      end
    end
  end

  // Select the read value
  assign pool_offset = read_word - POOL_WORD;

  always_comb begin
    read_value = '0;
    case (read_word)
      REG_ID[REG_ADDR_W-1:2]:          read_value = ID_VALUE;
      REG_VERSION[REG_ADDR_W-1:2]:     read_value = VERSION_VALUE;
      REG_SCRATCH[REG_ADDR_W-1:2]:     read_value = scratch;
      REG_STATUS[REG_ADDR_W-1:2]:      read_value = REG_DATA_W'({!sweeping, busy, sweeping});
      REG_SWEEP_ROW[REG_ADDR_W-1:2]:   read_value = REG_DATA_W'(sweep_count);
      REG_IRQ_STATUS[REG_ADDR_W-1:2]:  read_value = REG_DATA_W'(irq_status);
      REG_IRQ_ENABLE[REG_ADDR_W-1:2]:  read_value = REG_DATA_W'(irq_enable);
      REG_LOOKUP_LO[REG_ADDR_W-1:2]:   read_value = lookup_low;
      REG_LOOKUP_HI[REG_ADDR_W-1:2]:   read_value = lookup_snapshot;
      REG_CMD_COUNT[REG_ADDR_W-1:2]:   read_value = cmd_count;
      REG_CMD_ERRORS[REG_ADDR_W-1:2]:  read_value = cmd_errors;
      REG_ROUTES_V4[REG_ADDR_W-1:2]:   read_value = routes_v4;
      REG_ROUTES_V6[REG_ADDR_W-1:2]:   read_value = routes_v6;
      REG_HOST_ROUTES[REG_ADDR_W-1:2]: read_value = host_routes;
      REG_ACL_RULES[REG_ADDR_W-1:2]:   read_value = acl_rules;
      REG_STASH_USED[REG_ADDR_W-1:2]:  read_value = REG_DATA_W'(stat.stash_used);
      REG_STASH_HIGH[REG_ADDR_W-1:2]:  read_value = REG_DATA_W'(stash_high);
      REG_UPDATE_MAX[REG_ADDR_W-1:2]:  read_value = REG_DATA_W'(update_max);
      default: begin
        for (int unsigned p = 0; p < POOLS; p++) begin
          if (pool_offset == WORD_W'(p)) begin
            read_value = REG_DATA_W'(stat.pool_free[p]);
          end
        end
      end
    endcase
  end

  // Register read data and freeze the high lookup word on a LOOKUP_LO read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data       <= '0;
      lookup_snapshot <= '0;
    end else begin
      if (read_apply) begin
        read_data <= read_value;
      end
      if (clear_stats) begin
        lookup_snapshot <= '0;
      end else if (read_apply && (read_word == REG_LOOKUP_LO[REG_ADDR_W-1:2])) begin
        lookup_snapshot <= lookup_high + REG_DATA_W'(lookup_carry);
      end
    end
  end

  // Ignore protection, byte offset and the completion fields not counted
  logic unused;
  assign unused = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0],
                    cpl.reserved, cpl.tag};

endmodule

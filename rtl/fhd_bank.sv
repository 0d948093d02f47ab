// Table memory with lookup, update and sweep access

module fhd_bank
  import fhd_pkg::*;
#(
    parameter int unsigned ROWS = 1024,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned PORT_ADDR_W = 10,
    parameter int unsigned PORT_DATA_W = WIDTH,
    parameter int unsigned OFFSET = OFS_PROBE,
    parameter int unsigned LATENCY = RAM_LATENCY,
    parameter bit SWEPT = 1'b0,
    parameter int unsigned SEED = 1,
    localparam int unsigned ROW_ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
           fhd_slot_if.unit                   slot,
    input  logic                              lookup_en,
    // Node banks share one address width, and the smaller ones ignore the top bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [PORT_ADDR_W-1:0] lookup_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            [      WIDTH-1:0] rdata,
           fhd_bank_if.bank                   port
);

  localparam logic [PHASE_W-1:0] UPDATE_PHASE = update_phase(OFFSET);

  if (SWEPT && ROWS > SWEEP_ROWS) begin : g_sweep_check
    $error("fhd_bank: %0d rows do not fit the %0d-row reset sweep", ROWS, SWEEP_ROWS);
  end

  if (LATENCY < 2) begin : g_latency_check
    $error("fhd_bank: latency %0d is below the registered request and read data", LATENCY);
  end

  // The phase restarts at zero after reset
  localparam logic [PHASE_W-1:0] PHASE_BEFORE_UPDATE = update_phase(OFFSET + SLOT_PERIOD - 1);
  localparam bit UPDATE_AFTER_RESET = (UPDATE_PHASE == '0);

  logic                  update_phase_q;
  logic                  update_cycle;
  logic                  sweep_write;
  logic                  ram_en;
  logic                  ram_we;
  logic [ROW_ADDR_W-1:0] ram_addr;
  logic [     WIDTH-1:0] ram_wdata;
  logic [   LATENCY-1:0] read_pending;

  // Decode the update phase one cycle ahead
  // The phase broadcast crosses the whole block, so it feeds a register here rather than the
  // grant and the multiplexer select on the way to the memory request registers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_phase_q <= UPDATE_AFTER_RESET;
    end else begin
      update_phase_q <= (slot.phase == PHASE_BEFORE_UPDATE);
    end
  end

  // Grant the update port in its own cycle only
  assign update_cycle = update_phase_q && !slot.sweep;
  assign port.ack = port.req && update_cycle;

  // Sweep every row to zero while lookups and updates are held off
  assign sweep_write = SWEPT && slot.sweep && (32'(slot.sweep_row) < ROWS);

  always_comb begin
    ram_en = lookup_en;
    ram_we = 1'b0;
    ram_addr = ROW_ADDR_W'(lookup_addr);
    ram_wdata = WIDTH'(port.wdata);
    if (sweep_write) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = ROW_ADDR_W'(slot.sweep_row);
      ram_wdata = '0;
    end else if (port.ack) begin
      ram_en   = 1'b1;
      ram_we   = port.we;
      ram_addr = ROW_ADDR_W'(port.addr);
    end
  end

  fhd_ram_sp #(
      .ROWS(ROWS),
      .WIDTH(WIDTH),
      .LATENCY(LATENCY),
      .SEED(SEED)
  ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(rdata)
  );

  // Return update read data the memory's latency after the grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= '0;
    end else begin
      read_pending <= {read_pending[LATENCY-2:0], port.ack && !port.we};
    end
  end

  assign port.rvalid = read_pending[LATENCY-1];
  assign port.rdata  = PORT_DATA_W'(rdata);

endmodule

// Table memory port checks

module fhd_bank_chk
  import fhd_pkg::*;
#(
    parameter int unsigned REQUEST_W = 1,
    parameter int unsigned LATENCY = RAM_LATENCY,
    parameter int unsigned ROWS = 1,
    parameter int unsigned ROW_ADDR_W = 1,
    parameter logic [PHASE_W-1:0] UPDATE_PHASE = '0,
    parameter bit SWEPT = 1'b0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  sweep,
    input logic [   PHASE_W-1:0] phase,
    input logic                  update_cycle,
    input logic                  sweep_write,
    input logic                  lookup_en,
    input logic                  req,
    input logic                  we,
    input logic [ REQUEST_W-1:0] request,
    input logic                  ack,
    input logic                  rvalid,
    // Banks that are not swept leave the memory request unchecked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                  ram_en,
    input logic                  ram_we,
    input logic [ROW_ADDR_W-1:0] ram_addr
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WAIT_W = $clog2(SLOT_PERIOD + 1);

  logic [ WAIT_W-1:0] wait_count;
  logic [LATENCY-1:0] read_grants;

  // Match the early update phase decode to the slot broadcast
  assert property (@(posedge clk) disable iff (!rst_n)
      update_cycle == (phase == UPDATE_PHASE && !sweep))
  else $error("update cycle differs from the slot phase");


  // Read swept memories only at rows written since reset
  // A write presented in one cycle is visible to a read presented in the next, so this also
  // checks a read in the first cycle after the sweep against the last sweep write.
  if (SWEPT) begin : g_written
    logic written[ROWS];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int unsigned row = 0; row < ROWS; row++) begin
          written[row] <= 1'b0;
        end
      end else if (ram_en && ram_we && 32'(ram_addr) < ROWS) begin
        written[ram_addr] <= 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        ram_en && !ram_we |-> 32'(ram_addr) < ROWS && written[ram_addr])
    else $error("read of a row not written since reset");
  end

  // Lookups stay out of the update and sweep cycles
  assert property (@(posedge clk) disable iff (!rst_n) lookup_en |-> !update_cycle)
  else $error("lookup access in the bank's update cycle");

  assert property (@(posedge clk) disable iff (!rst_n) lookup_en |-> !sweep_write)
  else $error("lookup access during a sweep write");

  // Grant only a held request, in the update cycle and never beside a sweep write
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> req && update_cycle)
  else $error("ack without a request in the update cycle");

  assert property (@(posedge clk) disable iff (!rst_n) ack |-> !sweep_write)
  else $error("update access during a sweep write");

  assert property (@(posedge clk) disable iff (!rst_n) sweep_write |-> sweep)
  else $error("sweep write outside the sweep");

  // Return read data exactly the memory latency after each read grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_grants <= '0;
    end else begin
      read_grants <= LATENCY'({read_grants, ack && !we});
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) rvalid == read_grants[LATENCY-1])
  else $error("rvalid not the memory latency after a read ack");

  // Requests hold until granted
  assert property (@(posedge clk) disable iff (!rst_n) req && !ack |=> req && $stable(request))
  else $error("update request changed or dropped before ack");

  // Count cycles a request waits outside the sweep
  always_ff @(posedge clk) begin
    if (!rst_n || sweep || !req || ack) begin
      wait_count <= '0;
    end else begin
      wait_count <= wait_count + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) req && !sweep |-> wait_count < WAIT_W'(SLOT_PERIOD))
  else $error("update request waited more than a slot period");

endmodule

bind fhd_bank fhd_bank_chk #(
    .REQUEST_W(1 + PORT_ADDR_W + PORT_DATA_W),
    .LATENCY(LATENCY),
    .ROWS(ROWS),
    .ROW_ADDR_W(ROW_ADDR_W),
    .UPDATE_PHASE(UPDATE_PHASE),
    .SWEPT(SWEPT)
) u_bank_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .sweep       (slot.sweep),
    .phase       (slot.phase),
    .update_cycle(update_cycle),
    .sweep_write (sweep_write),
    .lookup_en   (lookup_en),
    .req         (port.req),
    .we          (port.we),
    .request     ({port.we, port.addr, port.wdata}),
    .ack         (port.ack),
    .rvalid      (port.rvalid),
    .ram_en      (ram_en),
    .ram_we      (ram_we),
    .ram_addr    (ram_addr)
);

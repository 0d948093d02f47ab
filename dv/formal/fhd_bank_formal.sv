// Bank update grant proof harness

module fhd_bank_formal
  import fhd_pkg::*;
#(
    localparam int unsigned BANK_ADDR_W = 4,
    localparam int unsigned BANK_DATA_W = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   key_valid,
    input logic                   req,
    input logic                   we,
    input logic [ BANK_ADDR_W-1:0] addr,
    input logic [ BANK_DATA_W-1:0] wdata,
    input logic [ BANK_ADDR_W-1:0] lookup_addr
);

  localparam int unsigned BANK_ROWS = 16;
  localparam int unsigned OFFSET = OFS_RESULT;
  localparam int unsigned WAIT_W = 4;

  fhd_slot_if slot ();
  fhd_bank_if #(
      .ADDR_W(BANK_ADDR_W),
      .DATA_W(BANK_DATA_W)
  ) port ();

  logic                   key_ready;
  logic                   sweeping;
  logic                   sweep_end;
  logic [SWEEP_ROW_W-1:0] sweep_count;
  logic [     OFFSET-1:0] accepted;
  logic [BANK_DATA_W-1:0] rdata;
  logic [     WAIT_W-1:0] wait_count;
  logic                   past_valid = 1'b0;

  fhd_ctl_slot u_slot (
      .clk(clk),
      .rst_n(rst_n),
      .slot(slot),
      .key_ready(key_ready),
      .sweeping(sweeping),
      .sweep_end(sweep_end),
      .sweep_count(sweep_count)
  );

  // Bring each accepted key to the bank at its offset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= '0;
    end else begin
      accepted <= {accepted[OFFSET-2:0], key_valid && key_ready};
    end
  end

  assign port.req   = req;
  assign port.we    = we;
  assign port.addr  = addr;
  assign port.wdata = wdata;

  fhd_bank #(
      .ROWS(BANK_ROWS),
      .WIDTH(BANK_DATA_W),
      .PORT_ADDR_W(BANK_ADDR_W),
      .OFFSET(OFFSET),
      .SWEPT(1'b1)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .slot(slot),
      .lookup_en(accepted[OFFSET-1]),
      .lookup_addr(lookup_addr),
      .rdata(rdata),
      .port(port)
  );

  // Start in reset
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    if (!past_valid) begin
      assume (!rst_n);
    end
  end

  // Hold a request and its contents until granted
  always_ff @(posedge clk) begin
    if (past_valid && $past(rst_n) && rst_n && $past(req && !port.ack)) begin
      assume (req && we == $past(we) && addr == $past(addr) && wdata == $past(wdata));
    end
  end

  // Count the cycles a request waits outside the sweep
  always_ff @(posedge clk) begin
    if (!rst_n || sweeping || !req || port.ack) begin
      wait_count <= '0;
    end else begin
      wait_count <= wait_count + 1'b1;
    end
  end

  // Grant every request within one slot period
  a_grant_bound :
  assert property (@(posedge clk) !rst_n || sweeping || !req || wait_count < WAIT_W'(SLOT_PERIOD - 1) || port.ack);

  // Keep lookups out of the update cycle
  a_lookup_apart :
  assert property (@(posedge clk) !rst_n || !(accepted[OFFSET-1] && port.ack));

endmodule

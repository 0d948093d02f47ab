// Update port of one table memory

interface fhd_bank_if #(
    parameter int unsigned ADDR_W = 16,
    parameter int unsigned DATA_W = 162
);
  logic              req;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [DATA_W-1:0] wdata;
  logic              ack;
  logic              rvalid;
  logic [DATA_W-1:0] rdata;

  modport engine(output req, we, addr, wdata, input ack, rvalid, rdata);
  modport bank(input req, we, addr, wdata, output ack, rvalid, rdata);
  modport monitor(input req, we, addr, wdata, ack, rvalid, rdata);
endinterface

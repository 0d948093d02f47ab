// Bank access of a route update sub-unit

interface fhd_rupd_access_if;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;

  logic                    req;
  logic                    we;
  logic [      BANK_W-1:0] bank;
  logic [BLOCK_ADDR_W-1:0] addr;
  logic [      WORD_W-1:0] wdata;
  logic                    ack;
  logic                    rvalid;
  logic [      WORD_W-1:0] rdata;

  modport unit(output req, we, bank, addr, wdata, input ack, rvalid, rdata);
  modport engine(input req, we, bank, addr, wdata, output ack, rvalid, rdata);
endinterface

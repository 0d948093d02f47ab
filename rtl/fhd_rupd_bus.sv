// Route update bank access routing

module fhd_rupd_bus
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input  access_owner_e                                                 owner,
           fhd_rupd_access_if.engine                                      walk,
           fhd_rupd_access_if.engine                                      copy,
           fhd_rupd_access_if.engine                                      skip,
           fhd_rupd_access_if.engine                                      publish,
    input  logic                     [       POOLS-1:0]                   fresh_pending,
    input  logic                     [       POOLS-1:0][BLOCK_ADDR_W-1:0] fresh_addr,
    input  logic                     [      WORD_W-1:0]                   fresh_word   [POOLS],
    output logic                     [       BANKS-1:0]                   own_req,
    output logic                     [       BANKS-1:0]                   own_we,
    output logic                     [BLOCK_ADDR_W-1:0]                   own_addr     [BANKS],
    output logic                     [      WORD_W-1:0]                   own_wdata    [BANKS],
    input  logic                     [       BANKS-1:0]                   own_ack,
    input  logic                     [       BANKS-1:0]                   own_rvalid,
    input  logic                     [      WORD_W-1:0]                   bank_rdata   [BANKS]
);

  logic                    acc_req;
  logic                    acc_we;
  logic [      BANK_W-1:0] acc_bank;
  logic [BLOCK_ADDR_W-1:0] acc_addr;
  logic [      WORD_W-1:0] acc_wdata;
  logic                    acc_ack;
  logic                    acc_rvalid;
  logic [      WORD_W-1:0] acc_rdata;

  // Share one access between walk, copy, skip row work and publishing write
  always_comb begin
    acc_req   = 1'b0;
    acc_we    = 1'b0;
    acc_bank  = publish.bank;
    acc_addr  = publish.addr;
    acc_wdata = publish.wdata;
    case (owner)
      OWNER_WALK: begin
        acc_req   = walk.req;
        acc_we    = 1'b0;
        acc_bank  = walk.bank;
        acc_addr  = walk.addr;
        acc_wdata = '0;
      end
      OWNER_COPY: begin
        acc_req   = copy.req;
        acc_we    = copy.we;
        acc_bank  = copy.bank;
        acc_addr  = copy.addr;
        acc_wdata = copy.wdata;
      end
      OWNER_SKIP: begin
        acc_req   = skip.req;
        acc_we    = skip.we;
        acc_bank  = skip.bank;
        acc_addr  = skip.addr;
        acc_wdata = skip.wdata;
      end
      OWNER_PUBLISH: begin
        acc_req = publish.req;
        acc_we  = publish.we;
      end
      default: acc_req = 1'b0;
    endcase
  end

  // Every unit sees the shared answer, and only the one that asked acts on it
  assign walk.ack       = acc_ack;
  assign walk.rvalid    = acc_rvalid;
  assign walk.rdata     = acc_rdata;
  assign copy.ack       = acc_ack;
  assign copy.rvalid    = acc_rvalid;
  assign copy.rdata     = acc_rdata;
  assign skip.ack       = acc_ack;
  assign skip.rvalid    = acc_rvalid;
  assign skip.rdata     = acc_rdata;
  assign publish.ack    = acc_ack;
  assign publish.rvalid = acc_rvalid;
  assign publish.rdata  = acc_rdata;

  // Route the access to its bank. A fresh row owns its pool's bank until it is written.
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      own_req[bank] = acc_req && (acc_bank == BANK_W'(bank));
      own_we[bank] = acc_we;
      own_addr[bank] = acc_addr;
      own_wdata[bank] = acc_wdata;
    end
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      if (fresh_pending[pool]) begin
        own_req[pool] = 1'b1;
        own_we[pool] = 1'b1;
        own_addr[pool] = fresh_addr[pool];
        own_wdata[pool] = fresh_word[pool];
      end
    end
    acc_ack = own_ack[acc_bank];
    acc_rvalid = own_rvalid[acc_bank];
    acc_rdata = bank_rdata[acc_bank];
  end

endmodule

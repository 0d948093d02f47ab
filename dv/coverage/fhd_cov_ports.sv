// Cover point sampling at the top ports

module fhd_cov_ports (
    input logic        clk,
    input logic        rst_n,
    input logic        s_cmd_tvalid,
    input logic        s_cmd_tready,
    input logic [63:0] s_cmd_tdata,
    input logic        s_cmd_tlast,
    input logic        m_cpl_tvalid,
    input logic        m_cpl_tready,
    input logic [63:0] m_cpl_tdata,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata
);

  `include "dv/tb/fhd_tb_coverage.svh"

  localparam logic [7:0] OP_ROUTE_INSERT = 8'h01;
  localparam logic [7:0] OP_ROUTE_DELETE = 8'h03;
  localparam logic [7:0] OP_HOST_INSERT = 8'h04;
  localparam logic [7:0] OP_ACL_INSERT = 8'h08;
  localparam logic [7:0] OP_RANGE_WRITE = 8'h0b;
  localparam logic [3:0] STATUS_OK = 4'd0;
  localparam logic [3:0] STATUS_BAD_LENGTH = 4'd6;
  localparam logic [9:0] STASH_USED_WORD = 10'h010;

  cg_command command_cov = new();
  cg_refusal refusal_cov = new();
  cg_prefix prefix_cov = new();
  cg_stash stash_cov = new();
  cg_cuckoo cuckoo_cov = new();

  logic [63:0] headers[$];
  logic first_beat;
  logic [9:0] read_word;

  function automatic logic known_opcode(logic [7:0] opcode);
    return opcode <= OP_RANGE_WRITE && opcode != 8'h07;
  endfunction

  // Keep each command's first beat until its completion
  always @(posedge clk) begin
    if (!rst_n) begin
      headers.delete();
      first_beat <= 1'b1;
    end else if (s_cmd_tvalid && s_cmd_tready) begin
      if (first_beat) headers.push_back(s_cmd_tdata);
      first_beat <= s_cmd_tlast;
    end
  end

  // Sample each completion against its command
  always @(posedge clk) begin
    if (rst_n && m_cpl_tvalid && m_cpl_tready) begin
      logic [ 7:0] opcode;
      logic [ 3:0] status;
      logic [63:0] header;
      logic        route;
      logic        long_prefix;

      opcode = m_cpl_tdata[7:0];
      status = m_cpl_tdata[19:16];
      header = '0;
      if (headers.size() > 0) header = headers.pop_front();
      route = header[7:0] inside {OP_ROUTE_INSERT, 8'h02, OP_ROUTE_DELETE};
      long_prefix = route && header[39:32] > (header[26] ? 8'd66 : 8'd32);

      command_cov.sample({known_opcode(opcode) ? opcode : 8'hff, status});
      if (status != STATUS_OK)
        refusal_cov.sample({status, status == STATUS_BAD_LENGTH && long_prefix});

      if (status == STATUS_OK && header[7:0] == opcode) begin
        if (opcode == OP_ROUTE_INSERT) prefix_cov.sample({1'b0, header[26]}, header[39:32]);
        if (opcode == OP_ROUTE_DELETE) prefix_cov.sample({1'b1, header[26]}, header[39:32]);
        if (opcode == OP_HOST_INSERT) cuckoo_cov.sample(1'b1, m_cpl_tdata[54:49]);
        if (opcode == OP_ACL_INSERT && !m_cpl_tdata[48])
          cuckoo_cov.sample(1'b0, m_cpl_tdata[54:49]);
      end
    end
  end

  // Sample STASH_USED reads
  always @(posedge clk) begin
    if (!rst_n) begin
      read_word <= '0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) read_word <= s_axil_araddr[11:2];
      if (s_axil_rvalid && s_axil_rready && read_word == STASH_USED_WORD)
        stash_cov.sample(s_axil_rdata);
    end
  end

endmodule

// Completion queue

module fhd_ctl_cplq
  import fhd_pkg::*;
#(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push,
    input  cpl_t                  push_data,
    output logic                  room,
    output logic [   LEVEL_W-1:0] level,
    output logic                  m_cpl_tvalid,
    input  logic                  m_cpl_tready,
    output logic [CMD_BEAT_W-1:0] m_cpl_tdata,
    output logic                  m_cpl_tlast
);

  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(DEPTH - 1);

  cpl_t               entries     [DEPTH];
  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] read_index;
  logic               pop;

  assign room = (level != FULL_LEVEL);
  assign pop  = m_cpl_tvalid && m_cpl_tready;

  // Store completions
  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_index] <= push_data;
    end
  end

  // Move the pointers and the fill level
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      level       <= '0;
    end else begin
      if (push) begin
        write_index <= (write_index == LAST_INDEX) ? '0 : write_index + 1'b1;
      end
      if (pop) begin
        read_index <= (read_index == LAST_INDEX) ? '0 : read_index + 1'b1;
      end
      if (push && !pop) begin
        level <= level + 1'b1;
      end else if (pop && !push) begin
        level <= level - 1'b1;
      end
    end
  end

  // Present the oldest completion, one beat per packet
  assign m_cpl_tvalid = rst_n && (level != '0);
  assign m_cpl_tdata  = entries[read_index];
  assign m_cpl_tlast  = 1'b1;

endmodule

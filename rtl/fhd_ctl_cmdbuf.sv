// Command packet buffers

module fhd_ctl_cmdbuf
  import fhd_pkg::*;
#(
    parameter  int unsigned BUFFERS  = 2,
    localparam int unsigned FILL_W   = BEAT_COUNT_W + 1,
    localparam int unsigned SELECT_W = (BUFFERS > 1) ? $clog2(BUFFERS) : 1
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     enable,
    input  logic                                     s_cmd_tvalid,
    output logic                                     s_cmd_tready,
    input  logic [   CMD_BEAT_W-1:0]                 s_cmd_tdata,
    input  logic                                     s_cmd_tlast,
    input  logic                                     take,
    output logic                                     pending,
    output logic [CMD_MAX_BEATS-1:0][CMD_BEAT_W-1:0] beats,
    output logic [       FILL_W-1:0]                 count,
    output logic                                     busy
);

  localparam logic [FILL_W-1:0] MAX_BEATS = FILL_W'(CMD_MAX_BEATS);
  localparam logic [FILL_W-1:0] OVERLONG = FILL_W'(CMD_MAX_BEATS + 1);
  localparam logic [SELECT_W-1:0] LAST_BUFFER = SELECT_W'(BUFFERS - 1);

  logic [CMD_MAX_BEATS-1:0][CMD_BEAT_W-1:0] store_beats [BUFFERS];
  logic [       FILL_W-1:0]                 store_count [BUFFERS];
  logic [      BUFFERS-1:0]                 full;
  logic [     SELECT_W-1:0]                 fill_select;
  logic [     SELECT_W-1:0]                 read_select;
  logic [       FILL_W-1:0]                 fill_count;
  logic [       FILL_W-1:0]                 fill_next;
  logic                                     beat_accept;

  // Accept beats while the filling buffer is free
  assign s_cmd_tready = rst_n && enable && !full[fill_select];
  assign beat_accept = s_cmd_tvalid && s_cmd_tready;

  // Count beats, saturating one past the longest command
  assign fill_next = (fill_count == OVERLONG) ? OVERLONG : fill_count + 1'b1;

  // Keep the first beats of each packet
  always_ff @(posedge clk) begin
    if (beat_accept && (fill_count < MAX_BEATS)) begin
      store_beats[fill_select][fill_count[BEAT_COUNT_W-1:0]] <= s_cmd_tdata;
    end
    if (beat_accept && s_cmd_tlast) begin
      store_count[fill_select] <= fill_next;
    end
  end

  // Track the filling packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_count  <= '0;
      fill_select <= '0;
    end else if (beat_accept) begin
      if (s_cmd_tlast) begin
        fill_count  <= '0;
        fill_select <= (fill_select == LAST_BUFFER) ? '0 : fill_select + 1'b1;
      end else begin
        fill_count <= fill_next;
      end
    end
  end

  // Hand buffers to dispatch in arrival order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_select <= '0;
    end else if (take) begin
      read_select <= (read_select == LAST_BUFFER) ? '0 : read_select + 1'b1;
    end
  end

  // Mark buffers full at tlast and free on take
  for (genvar b = 0; b < BUFFERS; b++) begin : g_full
    localparam logic [SELECT_W-1:0] INDEX = SELECT_W'(b);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        full[b] <= 1'b0;
      end else if (beat_accept && s_cmd_tlast && (fill_select == INDEX)) begin
        full[b] <= 1'b1;
      end else if (take && (read_select == INDEX)) begin
        full[b] <= 1'b0;
      end
    end
  end

  // Present the oldest packet
  assign pending = full[read_select];
  assign beats   = store_beats[read_select];
  assign count   = store_count[read_select];
  assign busy    = (|full) || (fill_count != '0);

endmodule

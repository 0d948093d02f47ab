// Slot arbiter and reset sweep

module fhd_ctl_slot
  import fhd_pkg::*;
#(
    parameter int unsigned ROWS = SWEEP_ROWS
) (
    input  logic                             clk,
    input  logic                             rst_n,
           fhd_slot_if.ctl                   slot,
    output logic                             key_ready,
    output logic                             sweeping,
    output logic                             sweep_end,
    output logic           [SWEEP_ROW_W-1:0] sweep_count
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(SLOT_PERIOD - 1);
  localparam logic [SWEEP_ROW_W-1:0] LAST_ROW = SWEEP_ROW_W'(ROWS - 1);

  logic [PHASE_W-1:0] phase;

  // Count the phase modulo the slot period
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else if (phase == LAST_PHASE) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  // Step the sweep one row per cycle
  assign sweep_end = sweeping && (sweep_count == LAST_ROW);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping <= 1'b1;
      sweep_count <= '0;
    end else if (sweeping) begin
      sweeping <= !sweep_end;
      sweep_count <= sweep_count + 1'b1;
    end
  end

  // Broadcast phase and sweep
  assign slot.phase = phase;
  assign slot.sweep = sweeping;
  assign slot.sweep_row = sweep_count;

  // Hold lookups off in reset, during the sweep and in the gap
  assign key_ready = rst_n && !sweeping && (phase != GAP_PHASE);

endmodule

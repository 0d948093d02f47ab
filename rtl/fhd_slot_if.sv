// Slot phase and reset sweep broadcast

interface fhd_slot_if;
  import fhd_pkg::*;

  logic [PHASE_W-1:0]     phase;
  logic                   sweep;
  logic [SWEEP_ROW_W-1:0] sweep_row;

  modport ctl(output phase, sweep, sweep_row);
  modport unit(input phase, sweep, sweep_row);
endinterface

// Decoded command to an update engine, and its outcome

interface fhd_cmd_if;
  import fhd_pkg::*;

  logic                valid;
  logic                ready;
  cmd_t                cmd;
  logic                done;
  status_e             status;
  logic [DETAIL_W-1:0] detail;
  logic                fence_open;
  logic                publish;

  modport ctl(output valid, cmd, fence_open, input ready, done, status, detail, publish);
  modport engine(input valid, cmd, fence_open, output ready, done, status, detail, publish);
  modport monitor(input valid, ready, cmd, done, status, detail, fence_open, publish);
endinterface

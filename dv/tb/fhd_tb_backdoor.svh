// Memory backdoor of the tests

// Reads and writes rows of the node, result and root table memories straight in the RAM
// simulation models, beside the design, for tests that plant a corrupted row. The bound module
// that serves the requests leaves its interface in hook.
class fhd_backdoor;
  static virtual fhd_tb_backdoor_if hook;
  virtual fhd_tb_backdoor_if vif;

  function new();
    vif = hook;
  endfunction

  // Hand one request to the serving module and wait until it has been served
  task serve(int unsigned op, int unsigned bank, int unsigned row, bit [226:0] wdata);
    int unsigned request;
    request = vif.request + 1;
    vif.op = op;
    vif.bank = bank;
    vif.row = row;
    vif.wdata = wdata;
    vif.request = request;
    do @(negedge vif.clk); while (vif.served != request);
  endtask

  task read(int unsigned bank, int unsigned row, output bit [226:0] word);
    serve(0, bank, row, '0);
    word = vif.rdata;
  endtask

  task write(int unsigned bank, int unsigned row, bit [226:0] word);
    serve(1, bank, row, word);
  endtask

  task checksum(int unsigned bank, output longint sum);
    serve(2, bank, 0, '0);
    sum = vif.checksum;
  endtask
endclass

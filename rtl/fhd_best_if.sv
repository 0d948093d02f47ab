// Best-match pointer from the trie, valid at OFS_RESULT

interface fhd_best_if;
  import fhd_pkg::*;

  logic                     valid;
  logic                     hit;
  logic [RESULT_ADDR_W-1:0] ptr;

  modport trie(output valid, hit, ptr);
  modport res(input valid, hit, ptr);
endinterface

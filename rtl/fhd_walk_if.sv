// Trie walk request, valid at OFS_LEVEL0

interface fhd_walk_if;
  import fhd_pkg::*;

  logic                  valid;
  logic                  root_valid;
  logic [ROOT_PTR_W-1:0] root_ptr;
  logic [TRIE_KEY_W-1:0] trie_key;

  modport key(output valid, root_valid, root_ptr, trie_key);
  modport trie(input valid, root_valid, root_ptr, trie_key);
endinterface

// Trie testbench signals

interface fhd_trie_tb_if (
    input logic clk
);
  import fhd_pkg::*;

  logic                                rst_n;
  logic            [      PHASE_W-1:0] phase;
  longint unsigned                     cycle;

  // Key side, in the acceptance cycle
  logic                                key_valid;
  logic                                root_valid;
  logic            [   ROOT_PTR_W-1:0] root_ptr;
  logic            [   TRIE_KEY_W-1:0] trie_key;

  // Node port grants seen in the previous cycle
  logic            [       LEVELS-1:0] ack_seen;

  // Node reads and best match
  logic            [       LEVELS-1:0] read_en;
  logic                                best_valid;
  logic                                best_hit;
  logic            [RESULT_ADDR_W-1:0] best_ptr;
endinterface

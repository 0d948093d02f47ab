// Trie levels 0 to 5 with flat ports

module fhd_trie_head_layout
  import fhd_pkg::*;
#(
    localparam int unsigned HEAD_LEVELS = 6,
    localparam int unsigned SEED_BASE   = 32'h7e10
) (
    input logic clk,
    input logic rst_n,

    // Slot phase
    input logic [    PHASE_W-1:0] slot_phase,
    input logic                   slot_sweep,
    input logic [SWEEP_ROW_W-1:0] slot_sweep_row,

    // Trie walk
    input logic                  walk_valid,
    input logic                  walk_root_valid,
    input logic [ROOT_PTR_W-1:0] walk_root_ptr,
    input logic [TRIE_KEY_W-1:0] walk_trie_key,

    // Node bank update ports
    input  logic [HEAD_LEVELS-1:0]                  node_port_req,
    input  logic [HEAD_LEVELS-1:0]                  node_port_we,
    input  logic [HEAD_LEVELS-1:0][NODE_ADDR_W-1:0] node_port_addr,
    input  logic [HEAD_LEVELS-1:0][NODE_PORT_W-1:0] node_port_wdata,
    output logic [HEAD_LEVELS-1:0]                  node_port_ack,
    output logic [HEAD_LEVELS-1:0]                  node_port_rvalid,
    output logic [HEAD_LEVELS-1:0][NODE_PORT_W-1:0] node_port_rdata,

    // Walk state after level 5
    output logic                     stage_valid,
    output logic                     stage_active,
    output logic [SKIP_LEVELS_W-1:0] stage_pass,
    output logic [  NODE_ADDR_W-1:0] stage_addr,
    output logic [   TRIE_KEY_W-1:0] stage_key,
    output logic                     stage_hit,
    output logic [RESULT_ADDR_W-1:0] stage_ptr
);

  fhd_slot_if slot ();
  fhd_bank_if #(
      .ADDR_W(NODE_ADDR_W),
      .DATA_W(NODE_PORT_W)
  ) node_port[HEAD_LEVELS] ();

  logic [    HEAD_LEVELS:0] chain_valid;
  logic [    HEAD_LEVELS:0] chain_active;
  logic [    HEAD_LEVELS:0] chain_hit;
  logic [SKIP_LEVELS_W-1:0] chain_pass   [HEAD_LEVELS+1];
  logic [  NODE_ADDR_W-1:0] chain_addr   [HEAD_LEVELS+1];
  logic [   TRIE_KEY_W-1:0] chain_key    [HEAD_LEVELS+1];
  logic [RESULT_ADDR_W-1:0] chain_ptr    [HEAD_LEVELS+1];
  logic [  HEAD_LEVELS-1:0] read_en;

  // Drive the unit inputs
  assign slot.phase = slot_phase;
  assign slot.sweep = slot_sweep;
  assign slot.sweep_row = slot_sweep_row;

  assign chain_valid[0] = walk_valid;
  assign chain_active[0] = walk_root_valid;
  assign chain_addr[0] = NODE_ADDR_W'(walk_root_ptr);
  assign chain_key[0] = walk_trie_key;
  assign chain_pass[0] = '0;
  assign chain_hit[0] = 1'b0;
  assign chain_ptr[0] = '0;

  // Bring out the node bank ports
  for (genvar level = 0; level < HEAD_LEVELS; level++) begin : g_node_port
    assign node_port[level].req = node_port_req[level];
    assign node_port[level].we = node_port_we[level];
    assign node_port[level].addr = node_port_addr[level];
    assign node_port[level].wdata = node_port_wdata[level];
    assign node_port_ack[level] = node_port[level].ack;
    assign node_port_rvalid[level] = node_port[level].rvalid;
    assign node_port_rdata[level] = node_port[level].rdata;
  end

  // Chain the level stages as the trie unit does
  for (genvar level = 0; level < HEAD_LEVELS; level++) begin : g_level
    assign read_en[level] = chain_valid[level] && chain_active[level] && (chain_pass[level] == '0);

    fhd_trie_level #(
        .LEVEL(level),
        .SEED (SEED_BASE + level)
    ) u_level (
        .clk(clk),
        .rst_n(rst_n),
        .slot(slot),
        .port(node_port[level]),
        .read_en(read_en[level]),
        .in_valid(chain_valid[level]),
        .in_active(chain_active[level]),
        .in_pass(chain_pass[level]),
        .in_addr(chain_addr[level]),
        .in_key(chain_key[level]),
        .in_hit(chain_hit[level]),
        .in_ptr(chain_ptr[level]),
        .out_valid(chain_valid[level+1]),
        .out_active(chain_active[level+1]),
        .out_pass(chain_pass[level+1]),
        .out_addr(chain_addr[level+1]),
        .out_key(chain_key[level+1]),
        .out_hit(chain_hit[level+1]),
        .out_ptr(chain_ptr[level+1])
    );
  end

  assign stage_valid  = chain_valid[HEAD_LEVELS];
  assign stage_active = chain_active[HEAD_LEVELS];
  assign stage_pass   = chain_pass[HEAD_LEVELS];
  assign stage_addr   = chain_addr[HEAD_LEVELS];
  assign stage_key    = chain_key[HEAD_LEVELS];
  assign stage_hit    = chain_hit[HEAD_LEVELS];
  assign stage_ptr    = chain_ptr[HEAD_LEVELS];

endmodule

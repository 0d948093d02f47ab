// Trie levels 6 to 10 and the best match register with flat ports

module fhd_trie_tail_layout
  import fhd_pkg::*;
#(
    localparam int unsigned FIRST_LEVEL = 6,
    localparam int unsigned TAIL_LEVELS = LEVELS - FIRST_LEVEL,
    localparam int unsigned SEED_BASE   = 32'h7e10
) (
    input logic clk,
    input logic rst_n,

    // Slot phase
    input logic [    PHASE_W-1:0] slot_phase,
    input logic                   slot_sweep,
    input logic [SWEEP_ROW_W-1:0] slot_sweep_row,

    // Walk state after level 5
    input logic                     stage_valid,
    input logic                     stage_active,
    input logic [SKIP_LEVELS_W-1:0] stage_pass,
    input logic [  NODE_ADDR_W-1:0] stage_addr,
    input logic [   TRIE_KEY_W-1:0] stage_key,
    input logic                     stage_hit,
    input logic [RESULT_ADDR_W-1:0] stage_ptr,

    // Node bank update ports
    input  logic [TAIL_LEVELS-1:0]                  node_port_req,
    input  logic [TAIL_LEVELS-1:0]                  node_port_we,
    input  logic [TAIL_LEVELS-1:0][NODE_ADDR_W-1:0] node_port_addr,
    input  logic [TAIL_LEVELS-1:0][NODE_PORT_W-1:0] node_port_wdata,
    output logic [TAIL_LEVELS-1:0]                  node_port_ack,
    output logic [TAIL_LEVELS-1:0]                  node_port_rvalid,
    output logic [TAIL_LEVELS-1:0][NODE_PORT_W-1:0] node_port_rdata,

    // Best match
    output logic                     best_valid,
    output logic                     best_hit,
    output logic [RESULT_ADDR_W-1:0] best_ptr
);

  fhd_slot_if slot ();
  fhd_bank_if #(
      .ADDR_W(NODE_ADDR_W),
      .DATA_W(NODE_PORT_W)
  ) node_port[TAIL_LEVELS] ();

  logic [    TAIL_LEVELS:0] chain_valid;
  logic [    TAIL_LEVELS:0] chain_active;
  logic [    TAIL_LEVELS:0] chain_hit;
  logic [SKIP_LEVELS_W-1:0] chain_pass   [TAIL_LEVELS+1];
  logic [  NODE_ADDR_W-1:0] chain_addr   [TAIL_LEVELS+1];
  logic [   TRIE_KEY_W-1:0] chain_key    [TAIL_LEVELS+1];
  logic [RESULT_ADDR_W-1:0] chain_ptr    [TAIL_LEVELS+1];
  logic [  TAIL_LEVELS-1:0] read_en;
  logic                     best_valid_q;
  logic                     best_hit_q;
  logic [RESULT_ADDR_W-1:0] best_ptr_q;
  logic                     unused_tail;

  // Drive the unit inputs
  assign slot.phase = slot_phase;
  assign slot.sweep = slot_sweep;
  assign slot.sweep_row = slot_sweep_row;

  assign chain_valid[0] = stage_valid;
  assign chain_active[0] = stage_active;
  assign chain_pass[0] = stage_pass;
  assign chain_addr[0] = stage_addr;
  assign chain_key[0] = stage_key;
  assign chain_hit[0] = stage_hit;
  assign chain_ptr[0] = stage_ptr;

  // Bring out the node bank ports
  for (genvar index = 0; index < TAIL_LEVELS; index++) begin : g_node_port
    assign node_port[index].req = node_port_req[index];
    assign node_port[index].we = node_port_we[index];
    assign node_port[index].addr = node_port_addr[index];
    assign node_port[index].wdata = node_port_wdata[index];
    assign node_port_ack[index] = node_port[index].ack;
    assign node_port_rvalid[index] = node_port[index].rvalid;
    assign node_port_rdata[index] = node_port[index].rdata;
  end

  // Chain the level stages as the trie unit does
  for (genvar index = 0; index < TAIL_LEVELS; index++) begin : g_level
    assign read_en[index] = chain_valid[index] && chain_active[index] && (chain_pass[index] == '0);

    fhd_trie_level #(
        .LEVEL(FIRST_LEVEL + index),
        .SEED (SEED_BASE + FIRST_LEVEL + index)
    ) u_level (
        .clk(clk),
        .rst_n(rst_n),
        .slot(slot),
        .port(node_port[index]),
        .read_en(read_en[index]),
        .in_valid(chain_valid[index]),
        .in_active(chain_active[index]),
        .in_pass(chain_pass[index]),
        .in_addr(chain_addr[index]),
        .in_key(chain_key[index]),
        .in_hit(chain_hit[index]),
        .in_ptr(chain_ptr[index]),
        .out_valid(chain_valid[index+1]),
        .out_active(chain_active[index+1]),
        .out_pass(chain_pass[index+1]),
        .out_addr(chain_addr[index+1]),
        .out_key(chain_key[index+1]),
        .out_hit(chain_hit[index+1]),
        .out_ptr(chain_ptr[index+1])
    );
  end

  // Register the best match as the trie unit does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_valid_q <= 1'b0;
      best_hit_q   <= 1'b0;
    end else begin
      best_valid_q <= chain_valid[TAIL_LEVELS];
      best_hit_q   <= chain_hit[TAIL_LEVELS];
    end
  end

  always_ff @(posedge clk) begin
    best_ptr_q <= chain_ptr[TAIL_LEVELS];
  end

  assign best_valid = best_valid_q;
  assign best_hit = best_hit_q;
  assign best_ptr = best_ptr_q;

  // Walk state past the last level has no reader
  assign unused_tail = ^{
    chain_active[TAIL_LEVELS],
    chain_pass[TAIL_LEVELS],
    chain_addr[TAIL_LEVELS],
    chain_key[TAIL_LEVELS]
  };

endmodule

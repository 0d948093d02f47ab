// Route update block keeper with flat ports

module fhd_rupd_blocks_layout
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Blocks the command needs and unlinks
    input logic                                 plan_start,
    input logic [        1:0]                   plan_phase,
    input logic                                 plan_delete_command,
    input logic [  POOLS-1:0]                   plan_need_mask,
    input logic [ POOL_W-1:0]                   plan_copy_pool,
    input logic [CLASS_W-1:0]                   plan_copy_class,
    input logic [  POOLS-1:0]                   plan_unlink_mask,
    input logic [  POOLS-1:0][BLOCK_ADDR_W-1:0] plan_unlink_base,
    input logic [  POOLS-1:0][     CLASS_W-1:0] plan_unlink_class,
    input logic                                 plan_publish,

    // Progress and the blocks taken
    output logic                               plan_busy,
    output logic                               plan_refused,
    output logic [POOLS-1:0]                   plan_taken_mask,
    output logic [POOLS-1:0][BLOCK_ADDR_W-1:0] plan_block_base,
    output logic [POOLS-1:0]                   plan_reserve_mask,
    output logic [POOLS-1:0][     CLASS_W-1:0] plan_reserve_class,
    output logic                               plan_start_room,
    output logic                               plan_defer_room,

    // Block requests
    output logic                    alloc_req,
    output logic [             1:0] alloc_op,
    output logic [      POOL_W-1:0] alloc_pool,
    output logic [     CLASS_W-1:0] alloc_size_class,
    output logic [BLOCK_ADDR_W-1:0] alloc_base,
    output logic                    alloc_use_reserve,
    output logic                    alloc_refill,
    output logic [     CLASS_W-1:0] alloc_refill_class,
    output logic [       POOLS-1:0] alloc_hold,
    output logic                    alloc_publish,
    input  logic                    alloc_ack,
    input  logic                    alloc_granted,
    input  logic                    alloc_from_reserve,
    input  logic [BLOCK_ADDR_W-1:0] alloc_grant_base,
    input  logic                    alloc_defer_room,
    input  logic                    alloc_start_room
);

  fhd_rupd_block_if plan ();
  fhd_alloc_if alloc ();

  // Drive the plan
  assign plan.start = plan_start;
  assign plan.phase = block_phase_e'(plan_phase);
  assign plan.delete_command = plan_delete_command;
  assign plan.need_mask = plan_need_mask;
  assign plan.copy_pool = plan_copy_pool;
  assign plan.copy_class = plan_copy_class;
  assign plan.unlink_mask = plan_unlink_mask;
  assign plan.unlink_base = plan_unlink_base;
  assign plan.unlink_class = plan_unlink_class;
  assign plan.publish = plan_publish;
  assign plan_busy = plan.busy;
  assign plan_refused = plan.refused;
  assign plan_taken_mask = plan.taken_mask;
  assign plan_block_base = plan.block_base;
  assign plan_reserve_mask = plan.reserve_mask;
  assign plan_reserve_class = plan.reserve_class;
  assign plan_start_room = plan.start_room;
  assign plan_defer_room = plan.defer_room;

  // Connect the allocator link. Its tag and link words pass through the bank ports part.
  assign alloc_req = alloc.req;
  assign alloc_op = alloc.op;
  assign alloc_pool = alloc.pool;
  assign alloc_size_class = alloc.size_class;
  assign alloc_base = alloc.base;
  assign alloc_use_reserve = alloc.use_reserve;
  assign alloc_refill = alloc.refill;
  assign alloc_refill_class = alloc.refill_class;
  assign alloc_hold = alloc.hold;
  assign alloc_publish = alloc.publish;
  assign alloc.ack = alloc_ack;
  assign alloc.granted = alloc_granted;
  assign alloc.from_reserve = alloc_from_reserve;
  assign alloc.grant_base = alloc_grant_base;
  assign alloc.defer_room = alloc_defer_room;
  assign alloc.start_room = alloc_start_room;

  fhd_rupd_blocks u_blocks (
      .clk  (clk),
      .rst_n(rst_n),
      .plan (plan),
      .alloc(alloc)
  );

endmodule

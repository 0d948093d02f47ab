// Block link between the route update sequencer and its block keeper

interface fhd_rupd_block_if;
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;

  // Blocks the command needs and unlinks
  logic                                         start;
  block_phase_e                                 phase;
  logic                                         delete_command;
  logic         [  POOLS-1:0]                   need_mask;
  logic         [ POOL_W-1:0]                   copy_pool;
  logic         [CLASS_W-1:0]                   copy_class;
  logic         [  POOLS-1:0]                   unlink_mask;
  logic         [  POOLS-1:0][BLOCK_ADDR_W-1:0] unlink_base;
  logic         [  POOLS-1:0][     CLASS_W-1:0] unlink_class;
  logic                                         publish;

  // Progress of the phase, and the blocks taken
  logic                                         busy;
  logic                                         refused;
  logic         [  POOLS-1:0]                   taken_mask;
  logic         [  POOLS-1:0][BLOCK_ADDR_W-1:0] block_base;

  // Reserve class drawn in each pool, given back by the block the command unlinks there
  logic         [  POOLS-1:0]                   reserve_mask;
  logic         [  POOLS-1:0][     CLASS_W-1:0] reserve_class;

  // Allocator gates
  logic                                         start_room;
  logic                                         defer_room;

  modport seq(
      output start, phase, delete_command, need_mask, copy_pool, copy_class, unlink_mask, unlink_base,
      unlink_class, publish,
      input busy, refused, taken_mask, block_base, reserve_mask, reserve_class, start_room,
      defer_room
  );
  modport blocks(
      input start, phase, delete_command, need_mask, copy_pool, copy_class, unlink_mask, unlink_base,
      unlink_class, publish,
      output busy, refused, taken_mask, block_base, reserve_mask, reserve_class, start_room,
      defer_room
  );
  modport monitor(
      input start, phase, delete_command, need_mask, copy_pool, copy_class, unlink_mask, unlink_base,
      unlink_class, publish, busy, refused, taken_mask, block_base, reserve_mask, reserve_class,
      start_room, defer_room
  );
endinterface

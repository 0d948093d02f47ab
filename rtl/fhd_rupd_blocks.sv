// Route update block keeper

module fhd_rupd_blocks
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          fhd_rupd_block_if.blocks plan,
          fhd_alloc_if.blocks      alloc
);

  logic                                checking;
  logic                                taking;
  logic                                unlinking;
  logic [ POOLS-1:0]                   checked_mask;
  logic [ POOLS-1:0]                   taken_mask;
  logic [ POOLS-1:0]                   unlinked_mask;
  logic [ POOLS-1:0]                   alloc_pending;
  logic [ POOLS-1:0]                   unlink_pending;
  logic [POOL_W-1:0]                   alloc_pool;
  logic [POOL_W-1:0]                   unlink_pool;
  logic [ POOLS-1:0]                   reserve_mask;
  logic [ POOLS-1:0][     CLASS_W-1:0] reserve_class;
  logic [ POOLS-1:0][BLOCK_ADDR_W-1:0] block_base;

  assign checking  = (plan.phase == PHASE_CHECK);
  assign taking    = (plan.phase == PHASE_TAKE);
  assign unlinking = (plan.phase == PHASE_UNLINK);

  // Pick the next pool to check or take from, and the next block to unlink
  always_comb begin
    alloc_pending = plan.need_mask & ~(checking ? checked_mask : taken_mask);
    unlink_pending = plan.unlink_mask & ~unlinked_mask;
    alloc_pool = '0;
    unlink_pool = '0;
    for (int unsigned pool = POOLS; pool > 0; pool--) begin
      if (alloc_pending[pool-1]) begin
        alloc_pool = POOL_W'(pool - 1);
      end
      if (unlink_pending[pool-1]) begin
        unlink_pool = POOL_W'(pool - 1);
      end
    end
  end

  // Block requests. A block unlinked in a pool whose reserve the command drew refills the class
  // drawn there, whichever array the command copied.
  always_comb begin
    alloc.req = 1'b0;
    alloc.op = BLOCK_TAKE;
    alloc.pool = alloc_pool;
    alloc.size_class = (alloc_pool == plan.copy_pool) ? plan.copy_class : '0;
    alloc.base = '0;
    alloc.use_reserve = plan.delete_command;
    alloc.refill = 1'b0;
    alloc.refill_class = '0;
    alloc.publish = plan.publish;
    alloc.hold = '0;
    if (checking || taking) begin
      alloc.hold = checked_mask & ~taken_mask;
    end
    if (checking) begin
      alloc.req = |alloc_pending;
      alloc.op  = BLOCK_CHECK;
    end else if (taking) begin
      alloc.req = |alloc_pending;
    end else if (unlinking) begin
      alloc.req = |unlink_pending;
      alloc.op = BLOCK_DEFER;
      alloc.pool = unlink_pool;
      alloc.size_class = plan.unlink_class[unlink_pool];
      alloc.base = plan.unlink_base[unlink_pool];
      alloc.refill = reserve_mask[unlink_pool];
      alloc.refill_class = reserve_class[unlink_pool];
    end
  end

  // Follow the phase's grants
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked_mask <= '0;
      taken_mask <= '0;
      unlinked_mask <= '0;
      reserve_mask <= '0;
    end else if (plan.start) begin
      checked_mask <= '0;
      taken_mask <= '0;
      unlinked_mask <= '0;
      reserve_mask <= '0;
    end else if (alloc.req && alloc.ack) begin
      if (checking && alloc.granted) begin
        checked_mask[alloc_pool] <= 1'b1;
      end
      if (taking) begin
        taken_mask[alloc_pool] <= 1'b1;
        if (alloc.from_reserve) begin
          reserve_mask[alloc_pool] <= 1'b1;
        end
      end
      if (unlinking) begin
        unlinked_mask[unlink_pool] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (taking && alloc.req && alloc.ack) begin
      block_base[alloc_pool] <= alloc.grant_base;
      reserve_class[alloc_pool] <= alloc.size_class;
    end
  end

  // Report progress
  assign plan.busy = ((checking || taking) && (alloc_pending != '0))
      || (unlinking && (unlink_pending != '0));
  assign plan.refused = checking && alloc.req && alloc.ack && !alloc.granted;
  assign plan.taken_mask = taken_mask;
  assign plan.block_base = block_base;
  assign plan.reserve_mask = reserve_mask;
  assign plan.reserve_class = reserve_class;
  assign plan.start_room = alloc.start_room;
  assign plan.defer_room = alloc.defer_room;

endmodule

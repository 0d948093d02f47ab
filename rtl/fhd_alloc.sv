// Node and result block allocator

module fhd_alloc
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
#(
    parameter int unsigned POOL_ROWS[POOLS] = POOL_ROWS_DEFAULT,
    parameter int unsigned RELEASE_DELAY = fhd_pkg::FREE_DELAY,
    parameter int unsigned QUEUE_DEPTH = fhd_alloc_pkg::DEFER_DEPTH
) (
    input logic              clk,
    input logic              rst_n,
          fhd_alloc_if.alloc link,
          fhd_stat_if.alloc  stat
);

  logic [       STAMP_W-1:0] now;
  logic [       STAMP_W-1:0] release_stamp;
  logic [         POOLS-1:0] pool_req;
  logic [         POOLS-1:0] pool_ack;
  logic [         POOLS-1:0] pool_granted;
  logic [         POOLS-1:0] pool_from_reserve;
  logic [         POOLS-1:0][BLOCK_ADDR_W-1:0] pool_grant_base;
  logic [         POOLS-1:0] pool_defer_full;
  logic [         POOLS-1:0] pool_start_ok;

  // Count cycles for release stamps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // Every block unlinked by a command is released RELEASE_DELAY cycles after its publishing write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_stamp <= '0;
    end else if (link.publish) begin
      release_stamp <= now + STAMP_W'(RELEASE_DELAY);
    end
  end

  // Steer the request to its pool
  for (genvar pool = 0; pool < POOLS; pool++) begin : g_req
    assign pool_req[pool] = link.req && (link.pool == POOL_W'(unsigned'(pool)));
  end

  // Level 0 and the result pool keep class-sized lists, and levels 1 to 10 merge
  fhd_alloc_list #(
      .POOL(0),
      .ROWS(POOL_ROWS[0]),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_root_pool (
      .clk(clk),
      .rst_n(rst_n),
      .req(pool_req[0]),
      .op(link.op),
      .size_class(link.size_class),
      .base(link.base),
      .use_reserve(link.use_reserve),
      .refill(link.refill),
      .refill_class(link.refill_class),
      .hold(link.hold[0]),
      .ack(pool_ack[0]),
      .granted(pool_granted[0]),
      .from_reserve(pool_from_reserve[0]),
      .grant_base(pool_grant_base[0]),
      .now(now),
      .release_stamp(release_stamp),
      .defer_full(pool_defer_full[0]),
      .start_ok(pool_start_ok[0]),
      .mem_req(link.mem_req[0]),
      .mem_we(link.mem_we[0]),
      .mem_addr(link.mem_addr[0]),
      .mem_wdata(link.mem_wdata[0]),
      .mem_ack(link.mem_ack[0]),
      .mem_rvalid(link.mem_rvalid[0]),
      .mem_rdata(link.mem_rdata[0]),
      .free_words(stat.pool_free[0])
  );

  for (genvar pool = 1; pool < LEVELS; pool++) begin : g_node_pool
    fhd_alloc_node #(
        .POOL(pool),
        .ROWS(POOL_ROWS[pool]),
        .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_pool (
        .clk(clk),
        .rst_n(rst_n),
        .req(pool_req[pool]),
        .op(link.op),
        .size_class(link.size_class),
        .base(link.base),
        .use_reserve(link.use_reserve),
        .refill(link.refill),
        .refill_class(link.refill_class),
        .hold(link.hold[pool]),
        .ack(pool_ack[pool]),
        .granted(pool_granted[pool]),
        .from_reserve(pool_from_reserve[pool]),
        .grant_base(pool_grant_base[pool]),
        .now(now),
        .release_stamp(release_stamp),
        .defer_full(pool_defer_full[pool]),
        .start_ok(pool_start_ok[pool]),
        .mem_req(link.mem_req[pool]),
        .mem_we(link.mem_we[pool]),
        .mem_addr(link.mem_addr[pool]),
        .mem_wdata(link.mem_wdata[pool]),
        .mem_ack(link.mem_ack[pool]),
        .mem_rvalid(link.mem_rvalid[pool]),
        .mem_rdata(link.mem_rdata[pool]),
        .free_words(stat.pool_free[pool])
    );
  end

  fhd_alloc_list #(
      .POOL(POOL_RESULT),
      .ROWS(POOL_ROWS[POOL_RESULT]),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_result_pool (
      .clk(clk),
      .rst_n(rst_n),
      .req(pool_req[POOL_RESULT]),
      .op(link.op),
      .size_class(link.size_class),
      .base(link.base),
      .use_reserve(link.use_reserve),
      .refill(link.refill),
      .refill_class(link.refill_class),
      .hold(link.hold[POOL_RESULT]),
      .ack(pool_ack[POOL_RESULT]),
      .granted(pool_granted[POOL_RESULT]),
      .from_reserve(pool_from_reserve[POOL_RESULT]),
      .grant_base(pool_grant_base[POOL_RESULT]),
      .now(now),
      .release_stamp(release_stamp),
      .defer_full(pool_defer_full[POOL_RESULT]),
      .start_ok(pool_start_ok[POOL_RESULT]),
      .mem_req(link.mem_req[POOL_RESULT]),
      .mem_we(link.mem_we[POOL_RESULT]),
      .mem_addr(link.mem_addr[POOL_RESULT]),
      .mem_wdata(link.mem_wdata[POOL_RESULT]),
      .mem_ack(link.mem_ack[POOL_RESULT]),
      .mem_rvalid(link.mem_rvalid[POOL_RESULT]),
      .mem_rdata(link.mem_rdata[POOL_RESULT]),
      .free_words(stat.pool_free[POOL_RESULT])
  );

  // Return the addressed pool's answer. Only that pool acknowledges.
  always_comb begin
    link.ack = 1'b0;
    link.granted = 1'b0;
    link.from_reserve = 1'b0;
    link.grant_base = '0;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      link.ack = link.ack || (pool_req[pool] && pool_ack[pool]);
      if (pool_req[pool]) begin
        link.granted = pool_granted[pool];
        link.from_reserve = pool_from_reserve[pool];
        link.grant_base = pool_grant_base[pool];
      end
    end
  end

  assign link.defer_room = (pool_defer_full == '0);
  assign link.start_room = (pool_start_ok == '1);

endmodule

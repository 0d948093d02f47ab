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

  logic [STAMP_W-1:0] now;
  logic [STAMP_W-1:0] release_stamp;
  logic [POOLS-1:0] pool_req;
  logic [POOLS-1:0] pool_ack;
  logic [POOLS-1:0] pool_granted;
  logic [POOLS-1:0] pool_from_reserve;
  logic [POOLS-1:0][BLOCK_ADDR_W-1:0] pool_grant_base;
  logic [POOLS-1:0] pool_defer_full;
  logic [POOLS-1:0] pool_start_ok;

  fhd_alloc_pool_if pool_link[POOLS] ();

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

  // Steer the request to its pool and its bank port to the route engine
  for (genvar pool = 0; pool < POOLS; pool++) begin : g_link
    // Keep only the pool's own address bits, so that no constant high bit reaches the shared
    // grant path
    localparam logic [BLOCK_ADDR_W-1:0] GRANT_MASK = BLOCK_ADDR_W'((1 << $clog2(
        POOL_ROWS[pool] + 1
    )) - 1);

    assign pool_req[pool] = link.req && (link.pool == POOL_W'(unsigned'(pool)));
    assign pool_link[pool].req = pool_req[pool];
    assign pool_link[pool].op = link.op;
    assign pool_link[pool].size_class = link.size_class;
    assign pool_link[pool].base = link.base;
    assign pool_link[pool].use_reserve = link.use_reserve;
    assign pool_link[pool].refill = link.refill;
    assign pool_link[pool].refill_class = link.refill_class;
    assign pool_link[pool].hold = link.hold[pool];
    assign pool_link[pool].now = now;
    assign pool_link[pool].release_stamp = release_stamp;
    assign pool_ack[pool] = pool_link[pool].ack;
    assign pool_granted[pool] = pool_link[pool].granted;
    assign pool_from_reserve[pool] = pool_link[pool].from_reserve;
    assign pool_grant_base[pool] = pool_link[pool].grant_base & GRANT_MASK;
    assign pool_defer_full[pool] = pool_link[pool].defer_full;
    assign pool_start_ok[pool] = pool_link[pool].start_ok;

    assign link.mem_req[pool] = pool_link[pool].mem_req;
    assign link.mem_we[pool] = pool_link[pool].mem_we;
    assign link.mem_addr[pool] = pool_link[pool].mem_addr;
    assign link.mem_wdata[pool] = pool_link[pool].mem_wdata;
    assign pool_link[pool].mem_ack = link.mem_ack[pool];
    assign pool_link[pool].mem_rvalid = link.mem_rvalid[pool];
    assign pool_link[pool].mem_rdata = link.mem_rdata[pool];
    assign stat.pool_free[pool] = pool_link[pool].free_words;
  end

  // Level 0 and the result pool keep class-sized lists, and levels 1 to 10 merge
  fhd_alloc_list #(
      .POOL(0),
      .ROWS(POOL_ROWS[0]),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_root_pool (
      .clk  (clk),
      .rst_n(rst_n),
      .link (pool_link[0])
  );

  for (genvar pool = 1; pool < LEVELS; pool++) begin : g_node_pool
    fhd_alloc_node #(
        .POOL(pool),
        .ROWS(POOL_ROWS[pool]),
        .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_pool (
        .clk  (clk),
        .rst_n(rst_n),
        .link (pool_link[pool])
    );
  end

  fhd_alloc_list #(
      .POOL(POOL_RESULT),
      .ROWS(POOL_ROWS[POOL_RESULT]),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_result_pool (
      .clk  (clk),
      .rst_n(rst_n),
      .link (pool_link[POOL_RESULT])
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

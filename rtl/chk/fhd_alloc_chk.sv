// Allocator checker

module fhd_alloc_chk
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
#(
    parameter int unsigned POOL_ROWS[POOLS] = POOL_ROWS_DEFAULT
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           link_req,
    input block_op_e                                      link_op,
    input logic      [      POOL_W-1:0]                   link_pool,
    input logic      [     CLASS_W-1:0]                   link_size_class,
    input logic      [BLOCK_ADDR_W-1:0]                   link_base,
    input logic                                           link_use_reserve,
    input logic                                           link_refill,
    input logic      [     CLASS_W-1:0]                   link_refill_class,
    input logic                                           link_ack,
    input logic                                           link_granted,
    input logic                                           link_from_reserve,
    input logic      [BLOCK_ADDR_W-1:0]                   link_grant_base,
    input logic                                           mem_req,
    input logic                                           mem_we,
    input logic      [      POOL_W-1:0]                   mem_pool,
    input logic      [BLOCK_ADDR_W-1:0]                   mem_addr,
    input link_t                                          mem_wdata,
    input logic                                           mem_ack,
    input logic                                           idle,
    input logic      [       POOLS-1:0][ POOL_FREE_W-1:0] free_words,
    input logic      [       POOLS-1:0][SIZE_CLASSES-1:0] reserve_valid,
    input logic                                           defer_pop,
    input defer_t                                         defer_head
);

  localparam int unsigned POOL_SHIFT = 20;

  longint unsigned cycle;
  longint unsigned defer_cycles[    $];
  int unsigned     allocated   [POOLS];
  int unsigned     deferred    [POOLS];
  bit              in_use      [longint unsigned];
  int unsigned     reserved    [POOLS];
  logic            balanced;
  block_t          released;

  function automatic longint unsigned word_key(input logic [POOL_W-1:0] pool,
                                               input logic [BLOCK_ADDR_W-1:0] addr);
    return (64'(pool) << POOL_SHIFT) | 64'(addr);
  endfunction

  // Track every word handed out, returned or waiting for release. The word map is an associative
  // array, which takes blocking updates only.
  assign released = defer_head.block;

  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      defer_cycles.delete();
      in_use.delete();
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        allocated[pool] <= 0;
        deferred[pool]  <= 0;
      end
    end else begin
      cycle <= cycle + 1;
      if (link_req && link_ack) begin
        case (link_op)
          BLOCK_TAKE: begin
            if (link_granted) begin
              assert (32'(link_grant_base) + 32'(class_size(
                  link_size_class
              )) <= POOL_ROWS[link_pool])
              else $error("block %0d:%0h passes the end of its pool", link_pool, link_grant_base);
              for (int unsigned word = 0; word < 32'(class_size(link_size_class)); word++) begin
                assert (!in_use.exists(word_key(link_pool, link_grant_base + BLOCK_ADDR_W'(word))))
                else
                  $error(
                      "word %0d:%0h handed out twice",
                      link_pool,
                      link_grant_base + BLOCK_ADDR_W'(word)
                  );
                in_use[word_key(link_pool, link_grant_base+BLOCK_ADDR_W'(word))] = 1'b1;
              end
              allocated[link_pool] <= allocated[link_pool] + 32'(class_size(link_size_class));
            end
          end
          BLOCK_FREE: begin
            for (int unsigned word = 0; word < 32'(class_size(link_size_class)); word++) begin
              assert (in_use.exists(word_key(link_pool, link_base + BLOCK_ADDR_W'(word))))
              else
                $error(
                    "word %0d:%0h freed but not allocated",
                    link_pool,
                    link_base + BLOCK_ADDR_W'(word)
                );
              in_use.delete(word_key(link_pool, link_base + BLOCK_ADDR_W'(word)));
            end
            allocated[link_pool] <= allocated[link_pool] - 32'(class_size(link_size_class));
          end
          BLOCK_DEFER: begin
            for (int unsigned word = 0; word < 32'(class_size(link_size_class)); word++) begin
              assert (in_use.exists(word_key(link_pool, link_base + BLOCK_ADDR_W'(word))))
              else
                $error(
                    "word %0d:%0h deferred but not allocated",
                    link_pool,
                    link_base + BLOCK_ADDR_W'(word)
                );
            end
            allocated[link_pool] <= allocated[link_pool] - 32'(class_size(link_size_class));
            deferred[link_pool]  <= deferred[link_pool] + 32'(class_size(link_size_class));
            defer_cycles.push_back(cycle);
          end
          default:
          assert (0)
          else $error("unknown block operation");
        endcase
      end
      if (defer_pop) begin
        assert (defer_cycles.size() != 0 && cycle - defer_cycles[0] >= 64'(FREE_DELAY))
        else $error("block %0d:%0h released early", released.pool, released.base);
        assert (!defer_head.refill || !reserve_valid[released.pool][defer_head.refill_class])
        else $error("reserve %0d:%0d refilled while whole", released.pool, defer_head.refill_class);
        if (defer_cycles.size() != 0) begin
          void'(defer_cycles.pop_front());
        end
        for (int unsigned word = 0; word < 32'(class_size(released.size_class)); word++) begin
          in_use.delete(word_key(released.pool, released.base + BLOCK_ADDR_W'(word)));
        end
        deferred[released.pool] <= deferred[released.pool] - 32'(class_size(released.size_class));
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // Free, allocated, deferred and reserve words fill every pool
  always_comb begin
    balanced = 1'b1;
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      reserved[pool] = 0;
      for (int unsigned size_class = 0; size_class < SIZE_CLASSES; size_class++) begin
        if (reserve_valid[pool][size_class]) begin
          reserved[pool] += CLASS_SIZE[size_class];
        end
      end
      if (32'(free_words[pool]) + allocated[pool] + deferred[pool] + reserved[pool]
          != POOL_ROWS[pool]) begin
        balanced = 1'b0;
      end
    end
  end

  // Counts move over several cycles inside an operation, so compare them between operations
  a_balanced :
  assert property (@(posedge clk) disable iff (!rst_n) idle && !link_ack |-> balanced);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_req && !link_ack |=> link_req && $stable(
      {link_op, link_pool, link_size_class, link_base}
  ));

  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) link_ack |-> link_req);

  a_class_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_req && link_op == BLOCK_TAKE |-> 32'(link_size_class) < pool_classes(
      32'(link_pool)
  ));

  // The reserve serves deletes only, and a refill names a class the block can hold
  a_reserve_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_req && link_ack && link_op == BLOCK_TAKE && link_from_reserve
      |-> link_granted && link_use_reserve);

  a_refill_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_req && link_op == BLOCK_DEFER && link_refill
      |-> link_refill_class <= link_size_class
      && !reserve_valid[link_pool][link_refill_class]);

  a_memory_held :
  assert property (@(posedge clk) disable iff (!rst_n) mem_req && !mem_ack |=> mem_req && $stable(
      {mem_we, mem_pool, mem_addr, mem_wdata}
  ));

endmodule

bind fhd_alloc fhd_alloc_chk #(
    .POOL_ROWS(POOL_ROWS)
) u_alloc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .link_req(link.req),
    .link_op(link.op),
    .link_pool(link.pool),
    .link_size_class(link.size_class),
    .link_base(link.base),
    .link_use_reserve(link.use_reserve),
    .link_refill(link.refill),
    .link_refill_class(link.refill_class),
    .link_ack(link.ack),
    .link_granted(link.granted),
    .link_from_reserve(link.from_reserve),
    .link_grant_base(link.grant_base),
    .mem_req(link.mem_req),
    .mem_we(link.mem_we),
    .mem_pool(link.mem_pool),
    .mem_addr(link.mem_addr),
    .mem_wdata(link.mem_wdata),
    .mem_ack(link.mem_ack),
    .idle(state == S_IDLE),
    .free_words(free_words),
    .reserve_valid(reserve_valid),
    .defer_pop(defer_pop),
    .defer_head(defer_head)
);

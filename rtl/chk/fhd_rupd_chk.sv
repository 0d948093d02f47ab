// Route update engine checker

module fhd_rupd_chk
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            cmd_valid,
    input logic                                            cmd_ready,
    input opcode_e                                         cmd_opcode,
    input logic                                            done,
    input status_e                                         status,
    input logic                                            publish,
    input logic                                            fence_open,
    input logic       [       BANKS-1:0]                   own_req,
    input logic       [       BANKS-1:0]                   own_we,
    input logic       [BLOCK_ADDR_W-1:0]                   own_addr          [BANKS],
    input logic       [      WORD_W-1:0]                   own_wdata         [BANKS],
    input logic       [       BANKS-1:0]                   own_ack,
    input logic                                            publishing,
    input logic       [       POOLS-1:0]                   need_mask,
    input logic       [       POOLS-1:0]                   taken_mask,
    input logic       [       POOLS-1:0][BLOCK_ADDR_W-1:0] block_base,
    input logic       [      POOL_W-1:0]                   copy_pool,
    input logic       [     CLASS_W-1:0]                   copy_class,
    input logic                                            alloc_req,
    input block_op_e                                       alloc_op,
    input logic                                            alloc_ack,
    input logic                                            alloc_granted,
    input logic                                            alloc_from_reserve,
    input logic       [      POOL_W-1:0]                   alloc_pool,
    input logic       [     CLASS_W-1:0]                   alloc_size_class,
    input logic                                            alloc_refill,
    input logic       [     CLASS_W-1:0]                   alloc_refill_class,
    input logic       [       POOLS-1:0]                   unlink_mask,
    input logic       [       POOLS-1:0][     CLASS_W-1:0] unlink_class,
    input logic       [       POOLS-1:0]                   reserve_mask,
    input logic       [       POOLS-1:0][     CLASS_W-1:0] reserve_class,
    input skip_mode_e                                      skip_mode,
    input logic                                            walk_req,
    input logic       [      BANK_W-1:0]                   walk_bank
);

  localparam int unsigned GAP_W = 8;

  logic                busy;
  logic                published;
  opcode_e             opcode;
  logic    [GAP_W-1:0] publish_gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      published <= 1'b0;
      opcode <= OP_NOP;
    end else begin
      if (cmd_valid && cmd_ready) begin
        busy   <= 1'b1;
        opcode <= cmd_opcode;
      end
      if (publish) begin
        published <= 1'b1;
      end
      if (done) begin
        busy <= 1'b0;
        published <= 1'b0;
      end
    end
  end

  // Count cycles since the last publishing write, saturating at the fence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      publish_gap <= GAP_W'(PUBLISH_FENCE);
    end else if (publish) begin
      publish_gap <= GAP_W'(1);
    end else if (publish_gap < GAP_W'(PUBLISH_FENCE)) begin
      publish_gap <= publish_gap + 1'b1;
    end
  end

  // Publishing writes of successive commands are PUBLISH_FENCE cycles apart or more
  a_publish_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
      !publish || publish_gap >= GAP_W'(PUBLISH_FENCE));

  // Command handshake and outcome
  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ready |-> !busy);

  a_done_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_status_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> status inside {ST_OK, ST_EXISTS, ST_NOT_FOUND, ST_NO_SPACE, ST_BAD_ROW});

  // A walk reads the root table and node levels 0 to 10 only, whatever the rows hold
  a_walk_in_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req |-> walk_bank < BANK_W'(LEVELS) || walk_bank == BANK_W'(BANK_ROOT));

  // A command that meets a row it must not follow takes no block
  a_bad_row_takes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && status == ST_BAD_ROW |-> taken_mask == '0);

  a_no_space_on_insert :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && status == ST_NO_SPACE |-> opcode == OP_ROUTE_INSERT);

  a_delete_never_no_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && opcode == OP_ROUTE_DELETE |-> status != ST_NO_SPACE);

  // Only deletes draw on the reserve, and a delete is never refused a block
  a_reserve_for_delete :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_req && alloc_ack && alloc_op == BLOCK_TAKE && alloc_granted && alloc_from_reserve
      |-> opcode == OP_ROUTE_DELETE);

  // Inserts check every pool first and deletes may draw on the reserve, so every take is granted
  a_take_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(alloc_req && alloc_ack && alloc_op == BLOCK_TAKE) || alloc_granted);

  // A delete that draws a pool's reserve unlinks a block of that pool of the class drawn or
  // larger, and the release of that block gives the class back
  for (genvar pool = 0; pool < POOLS; pool++) begin : g_reserve
    a_reserve_given_back :
    assert property (@(posedge clk) disable iff (!rst_n)
        done && status == ST_OK && reserve_mask[pool]
        |-> unlink_mask[pool] && unlink_class[pool] >= reserve_class[pool]);
  end

  a_refill_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_req && alloc_op == BLOCK_DEFER && alloc_refill
      |-> reserve_mask[alloc_pool] && alloc_refill_class <= alloc_size_class);

  a_check_on_insert :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(alloc_req && alloc_op == BLOCK_CHECK) || opcode == OP_ROUTE_INSERT);

  // One publishing write per successful command, none otherwise
  a_publish_in_fence :
  assert property (@(posedge clk) disable iff (!rst_n) publish |-> fence_open && busy);

  // The fence counts from the cycle in which the publishing write is granted at its bank
  a_publish_written :
  assert property (@(posedge clk) disable iff (!rst_n) !publish || |(own_req & own_we & own_ack));

  a_publish_once :
  assert property (@(posedge clk) disable iff (!rst_n) publish |-> !published);

  a_publish_before_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && status == ST_OK |-> published || publish);

  // Inserts split skip rows and deletes merge chains, never the other way round
  a_split_on_insert :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && skip_mode == SKIP_SPLIT |-> opcode == OP_ROUTE_INSERT);

  a_merge_on_delete :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && skip_mode inside {SKIP_MERGE_NODE, SKIP_MERGE_SURVIVOR} |-> opcode == OP_ROUTE_DELETE);

  a_quiet_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && status != ST_OK |-> !published && !publish);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [BLOCK_ADDR_W-1:0] addr;
    logic [      WORD_W-1:0] wdata;

    assign addr  = own_addr[bank];
    assign wdata = own_wdata[bank];

    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        own_req[bank] && !own_ack[bank] |=> own_req[bank] && $stable(
        {own_we[bank], addr, wdata}
    ));

    // A skip row is written only at levels 1 to 9, and its target level is a node level
    if (bank < LEVELS) begin : g_level
      // Only the length of a skip row is checked here
      /* verilator lint_off UNUSEDSIGNAL */
      skip_t fields;
      /* verilator lint_on UNUSEDSIGNAL */
      logic  skip_write;

      assign fields = skip_t'(wdata[NODE_FIELDS_W-1:0]);
      assign skip_write = own_req[bank] && own_we[bank] && own_ack[bank] && wdata[ROW_TYPE_BIT];

      a_skip_row_format :
      assert property (@(posedge clk) disable iff (!rst_n)
          !skip_write || (bank != 0 && fields.levels != '0
          && 32'(bank) + 32'(fields.levels) < LEVELS));
    end

    // Every write ahead of the publishing write lands in a block taken by this command
    if (bank < POOLS) begin : g_pool
      logic [BLOCK_WORDS_W-1:0] block_words;

      assign block_words = class_size((copy_pool == POOL_W'(unsigned'(bank))) ? copy_class : '0);

      a_write_unreachable :
      assert property (@(posedge clk) disable iff (!rst_n)
          own_req[bank] && own_we[bank] && own_ack[bank] && !publishing |->
          taken_mask[bank] && (taken_mask == need_mask)
          && addr >= block_base[bank] && addr < block_base[bank] + BLOCK_ADDR_W'(block_words));
    end else begin : g_root
      a_root_publish_only :
      assert property (@(posedge clk) disable iff (!rst_n)
          own_req[bank] && own_we[bank] && own_ack[bank] |-> publishing);
    end
  end

endmodule

bind fhd_rupd fhd_rupd_chk u_rupd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd.valid),
    .cmd_ready(cmd.ready),
    .cmd_opcode(cmd.cmd.opcode),
    .done(cmd.done),
    .status(cmd.status),
    .publish(cmd.publish),
    .fence_open(cmd.fence_open),
    .own_req(own_req),
    .own_we(own_we),
    .own_addr(own_addr),
    .own_wdata(own_wdata),
    .own_ack(own_ack),
    .publishing(owner == OWNER_PUBLISH),
    .need_mask(blocks.need_mask),
    .taken_mask(blocks.taken_mask),
    .block_base(blocks.block_base),
    .copy_pool(blocks.copy_pool),
    .copy_class(blocks.copy_class),
    .alloc_req(alloc.req),
    .alloc_op(alloc.op),
    .alloc_ack(alloc.ack),
    .alloc_granted(alloc.granted),
    .alloc_from_reserve(alloc.from_reserve),
    .alloc_pool(alloc.pool),
    .alloc_size_class(alloc.size_class),
    .alloc_refill(alloc.refill),
    .alloc_refill_class(alloc.refill_class),
    .unlink_mask(blocks.unlink_mask),
    .unlink_class(blocks.unlink_class),
    .reserve_mask(blocks.reserve_mask),
    .reserve_class(blocks.reserve_class),
    .skip_mode(skip_mode),
    .walk_req(walk_req),
    .walk_bank(walk_bank)
);

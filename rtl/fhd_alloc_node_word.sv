// Node pool tag words and block arithmetic

module fhd_alloc_node_word
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
#(
    parameter int unsigned POOL = 1,
    parameter int unsigned ROWS = LEVEL_ROWS[1],
    localparam int unsigned RESERVE_CLASSES = reserve_fit_classes(POOL, ROWS),
    localparam int unsigned POOL_ADDR_W = node_addr_w(ROWS)
) (
    input node_state_e                   state,
    input logic                          read_sent,
    input logic        [    CLASS_W-1:0] init_class,
    input logic                          init_last,
    input logic        [POOL_ADDR_W-1:0] bump,
    input logic        [POOL_ADDR_W-1:0] span_base,
    input logic        [POOL_ADDR_W-1:0] span_size,
    input logic        [POOL_ADDR_W-1:0] refill_size,
    input logic        [POOL_ADDR_W-1:0] part_size,
    input logic        [POOL_ADDR_W-1:0] push_base,
    input logic        [POOL_ADDR_W-1:0] push_size,
    input logic        [POOL_ADDR_W-1:0] unlink_base,
    input logic                          unlink_prev_valid,
    input logic        [POOL_ADDR_W-1:0] unlink_prev,
    input logic                          unlink_next_valid,
    input logic        [POOL_ADDR_W-1:0] unlink_next,
    input logic        [POOL_ADDR_W-1:0] neighbour_size,
    input logic                          neighbour_link_valid,
    input logic        [POOL_ADDR_W-1:0] neighbour_link,
    input logic                          head_read_valid,
    input logic        [POOL_ADDR_W-1:0] head_read_addr,

    // Bank port
    output logic                    mem_req,
    output logic                    mem_we,
    output logic [BLOCK_ADDR_W-1:0] mem_addr,
    output logic [ALLOC_WORD_W-1:0] mem_wdata,
    input  logic [ALLOC_WORD_W-1:0] mem_rdata,

    // Word read back
    output logic                   read_is_tag,
    output logic [POOL_ADDR_W-1:0] read_size,
    output logic                   read_prev_valid,
    output logic [POOL_ADDR_W-1:0] read_prev,
    output logic                   read_next_valid,
    output logic [POOL_ADDR_W-1:0] read_next,

    // Sums and tests of the operation in hand
    output logic [POOL_ADDR_W-1:0] access_addr,
    output logic [POOL_ADDR_W-1:0] end_sum,
    output logic [POOL_ADDR_W-1:0] size_sum,
    output logic                   release_at_top,
    output logic                   release_above_bump,
    output logic                   unlink_is_head
);

  localparam int unsigned RESERVE_BASE = ROWS - reserve_offset(RESERVE_CLASSES);
  localparam int unsigned BUMP_LIMIT = ROWS - reserve_fit_words(POOL, ROWS);

  typedef logic [POOL_ADDR_W-1:0] addr_t;
  typedef logic [(1 << (CLASS_W + 1))-1:0][POOL_ADDR_W-1:0] init_table_t;

  // End words of each reserve block, cleared after reset, indexed by class and last word
  function automatic init_table_t init_table();
    init_table = '0;
    for (int unsigned index = 0; index < RESERVE_CLASSES; index++) begin
      init_table[2*index] = POOL_ADDR_W'(RESERVE_BASE + reserve_offset(index));
      init_table[2*index+1] =
          POOL_ADDR_W'(RESERVE_BASE + reserve_offset(index) + CLASS_SIZE[index] - 1);
    end
  endfunction

  localparam init_table_t INIT_ADDR = init_table();

  // The pad bits of a tag read back are never used
  /* verilator lint_off UNUSEDSIGNAL */
  free_tag_t read_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      tag_write;
  free_tag_t write_tag;
  addr_t     end_base;
  addr_t     end_size;
  addr_t     last_addr;
  addr_t     size_left;
  addr_t     size_right;
  logic      size_subtract;

  // Decode the word read back. Tags are written by this pool only, so their sizes and links
  // fit the pool's address width.
  assign read_tag = tag_of(mem_rdata);
  assign read_is_tag = is_tag(mem_rdata);
  assign read_size = addr_t'(read_tag.size);
  assign read_prev_valid = read_tag.prev_valid;
  assign read_prev = addr_t'(read_tag.prev);
  assign read_next_valid = read_tag.next_valid;
  assign read_next = addr_t'(read_tag.next);

  // Add block ends: the end of the span, of a refill's head, or of the push block
  always_comb begin
    end_base = span_base;
    end_size = span_size;
    case (state)
      NODE_REFILL_LAST, NODE_REFILL_DONE: end_size = refill_size;
      NODE_PUSH_LAST: begin
        end_base = push_base;
        end_size = push_size;
      end
      default: end_size = span_size;
    endcase
  end

  assign end_sum   = end_base + end_size;
  assign last_addr = ((state == NODE_BELOW) ? span_base : end_sum) - addr_t'(1);

  // Add or subtract sizes: a split's remainder, a lower neighbour's base, a merge, a refill's rest
  always_comb begin
    size_left = push_size;
    size_right = part_size;
    size_subtract = 1'b0;
    case (state)
      NODE_POP: begin
        size_left = read_size;
        size_right = span_size;
        size_subtract = 1'b1;
      end
      NODE_BELOW: begin
        size_left = span_base;
        size_right = read_size;
        size_subtract = 1'b1;
      end
      NODE_REFILL_DONE: begin
        size_left = span_size;
        size_right = refill_size;
        size_subtract = 1'b1;
      end
      default: size_subtract = 1'b0;
    endcase
  end

  assign size_sum = size_left + (size_subtract ? ~size_right : size_right) + addr_t'(size_subtract);

  // Skip the read above a block that ends at the last row. The tiled memory rounds its rows up,
  // so the word past the pool holds power-up contents that can look like a free tag.
  assign release_at_top = (end_sum == addr_t'(ROWS));

  // Skip the read below the lowest reserve block once a delete has drawn it, because the word
  // below lies in the bump region while the bump pointer is short of the reserve, and is then
  // never written or holds a stale tag left by a lowering.
  assign release_above_bump = (span_base == addr_t'(BUMP_LIMIT)) && (bump != span_base);

  assign unlink_is_head = head_read_valid && (head_read_addr == unlink_base);

  // Tag and link accesses, one at a time
  always_comb begin
    mem_req = 1'b0;
    mem_we = 1'b1;
    access_addr = span_base;
    tag_write = 1'b0;
    write_tag = '0;
    case (state)
      NODE_INIT: begin
        mem_req = (RESERVE_CLASSES != 0);
        access_addr = INIT_ADDR[{init_class, init_last}];
      end
      NODE_POP: begin
        mem_req = !read_sent;
        mem_we = 1'b0;
        access_addr = head_read_addr;
      end
      NODE_CLEAR_FIRST, NODE_REFILL_FIRST: mem_req = 1'b1;
      NODE_CLEAR_LAST, NODE_REFILL_LAST: begin
        mem_req = 1'b1;
        access_addr = last_addr;
      end
      NODE_BELOW: begin
        mem_req = !read_sent && !release_above_bump;
        mem_we = 1'b0;
        access_addr = last_addr;
      end
      NODE_BELOW_HEAD: begin
        mem_req = !read_sent;
        mem_we = 1'b0;
        access_addr = unlink_base;
      end
      NODE_ABOVE: begin
        mem_req = !read_sent && (end_sum != bump) && !release_at_top;
        mem_we = 1'b0;
        access_addr = end_sum;
      end
      NODE_UNLINK_PREV_READ: begin
        mem_req = !read_sent;
        mem_we = 1'b0;
        access_addr = unlink_prev;
      end
      NODE_UNLINK_PREV_WRITE: begin
        mem_req = 1'b1;
        access_addr = unlink_prev;
        tag_write = 1'b1;
        write_tag.size = TAG_SIZE_W'(neighbour_size);
        write_tag.prev_valid = neighbour_link_valid;
        write_tag.prev = NODE_ADDR_W'(neighbour_link);
        write_tag.next_valid = unlink_next_valid;
        write_tag.next = NODE_ADDR_W'(unlink_next);
      end
      NODE_UNLINK_NEXT_READ: begin
        mem_req = !read_sent;
        mem_we = 1'b0;
        access_addr = unlink_next;
      end
      NODE_UNLINK_NEXT_WRITE: begin
        mem_req = 1'b1;
        access_addr = unlink_next;
        tag_write = 1'b1;
        write_tag.size = TAG_SIZE_W'(neighbour_size);
        write_tag.prev_valid = unlink_prev_valid;
        write_tag.prev = NODE_ADDR_W'(unlink_prev);
        write_tag.next_valid = neighbour_link_valid;
        write_tag.next = NODE_ADDR_W'(neighbour_link);
      end
      NODE_PUSH_OLD_READ: begin
        mem_req = !read_sent && head_read_valid;
        mem_we = 1'b0;
        access_addr = head_read_addr;
      end
      NODE_PUSH_OLD_WRITE: begin
        mem_req = 1'b1;
        access_addr = head_read_addr;
        tag_write = 1'b1;
        write_tag.size = TAG_SIZE_W'(neighbour_size);
        write_tag.prev_valid = 1'b1;
        write_tag.prev = NODE_ADDR_W'(push_base);
        write_tag.next_valid = neighbour_link_valid;
        write_tag.next = NODE_ADDR_W'(neighbour_link);
      end
      NODE_PUSH_FIRST: begin
        mem_req = 1'b1;
        access_addr = push_base;
        tag_write = 1'b1;
        write_tag.size = TAG_SIZE_W'(push_size);
        write_tag.next_valid = head_read_valid;
        write_tag.next = NODE_ADDR_W'(head_read_addr);
      end
      NODE_PUSH_LAST: begin
        mem_req = 1'b1;
        access_addr = last_addr;
        tag_write = 1'b1;
        write_tag.size = TAG_SIZE_W'(push_size);
      end
      default: mem_req = 1'b0;
    endcase
    mem_addr  = BLOCK_ADDR_W'(access_addr);
    mem_wdata = tag_write ? tag_word(write_tag) : '0;
  end

endmodule

// Route update array copy

module fhd_rupd_copy
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      start,
    input  logic                                      remove,
    input  logic                   [      BANK_W-1:0] bank,
    input  logic                   [BLOCK_ADDR_W-1:0] src,
    input  logic                   [BLOCK_ADDR_W-1:0] dst,
    input  logic                   [     COUNT_W-1:0] count,
    input  logic                   [     COUNT_W-1:0] rank,
    input  logic                   [      WORD_W-1:0] fresh,
    output logic                                      done,
           fhd_rupd_access_if.unit                    access
);

  typedef enum logic [2:0] {
    C_IDLE,
    C_NEXT,
    C_READ,
    C_WAIT,
    C_WRITE
  } state_e;

  state_e               state;
  logic   [COUNT_W-1:0] index;
  logic   [COUNT_W-1:0] offset;
  logic   [ WORD_W-1:0] wdata;

  // Source word for each destination word, skipping the removed entry or the new one
  always_comb begin
    offset = index;
    if (remove && index >= rank) begin
      offset = index + 1'b1;
    end else if (!remove && index > rank) begin
      offset = index - 1'b1;
    end
  end

  assign access.req  = (state == C_READ) || (state == C_WRITE);
  assign access.we   = (state == C_WRITE);
  assign access.bank = bank;

  always_comb begin
    access.addr = dst + BLOCK_ADDR_W'(index);
    if (state == C_READ) begin
      access.addr = src + BLOCK_ADDR_W'(offset);
    end
  end

  assign access.wdata = wdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= C_IDLE;
      done  <= 1'b0;
      index <= '0;
    end else begin
      done <= 1'b0;
      case (state)
        C_IDLE: begin
          if (start) begin
            index <= '0;
            state <= C_NEXT;
          end
        end

        C_NEXT: begin
          if (index == count) begin
            done  <= 1'b1;
            state <= C_IDLE;
          end else if (!remove && index == rank) begin
            wdata <= fresh;
            state <= C_WRITE;
          end else begin
            state <= C_READ;
          end
        end

        C_READ: begin
          if (access.ack) begin
            state <= C_WAIT;
          end
        end

        C_WAIT: begin
          if (access.rvalid) begin
            wdata <= access.rdata;
            state <= C_WRITE;
          end
        end

        C_WRITE: begin
          if (access.ack) begin
            index <= index + 1'b1;
            state <= C_NEXT;
          end
        end

        default: state <= C_IDLE;
      endcase
    end
  end

endmodule

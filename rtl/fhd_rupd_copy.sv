// Route update array copy

module fhd_rupd_copy
  import fhd_pkg::*;
  import fhd_alloc_pkg::*;
  import fhd_rupd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic                    remove,
    input  logic [      BANK_W-1:0] bank,
    input  logic [BLOCK_ADDR_W-1:0] src,
    input  logic [BLOCK_ADDR_W-1:0] dst,
    input  logic [     COUNT_W-1:0] count,
    input  logic [     COUNT_W-1:0] rank,
    input  logic [      WORD_W-1:0] fresh,
    output logic                    done,
    output logic                    acc_req,
    output logic                    acc_we,
    output logic [      BANK_W-1:0] acc_bank,
    output logic [BLOCK_ADDR_W-1:0] acc_addr,
    output logic [      WORD_W-1:0] acc_wdata,
    input  logic                    acc_ack,
    input  logic                    acc_rvalid,
    input  logic [      WORD_W-1:0] acc_rdata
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

  // Source word for each destination word, skipping the removed entry or the new one
  always_comb begin
    offset = index;
    if (remove && index >= rank) begin
      offset = index + 1'b1;
    end else if (!remove && index > rank) begin
      offset = index - 1'b1;
    end
  end

  assign acc_req  = (state == C_READ) || (state == C_WRITE);
  assign acc_we   = (state == C_WRITE);
  assign acc_bank = bank;

  always_comb begin
    acc_addr = dst + BLOCK_ADDR_W'(index);
    if (state == C_READ) begin
      acc_addr = src + BLOCK_ADDR_W'(offset);
    end
  end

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
            acc_wdata <= fresh;
            state <= C_WRITE;
          end else begin
            state <= C_READ;
          end
        end

        C_READ: begin
          if (acc_ack) begin
            state <= C_WAIT;
          end
        end

        C_WAIT: begin
          if (acc_rvalid) begin
            acc_wdata <= acc_rdata;
            state <= C_WRITE;
          end
        end

        C_WRITE: begin
          if (acc_ack) begin
            index <= index + 1'b1;
            state <= C_NEXT;
          end
        end

        default: state <= C_IDLE;
      endcase
    end
  end

endmodule

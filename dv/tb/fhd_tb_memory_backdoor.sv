// Memory backdoor of the RTL testbench

// Serves the tests' backdoor requests from the RAM simulation models: banks 0 to 10 are the trie
// levels, 11 the result memory and 12 the VRF root table. It is bound into fhd_tb only in RTL
// builds, because a netlist has no simulation models to reach.
module fhd_tb_memory_backdoor (
    input logic clk
);
  import fhd_tb_pkg::*;

  localparam int unsigned BackdoorResult = 11;

  fhd_tb_backdoor_if backdoor (.clk(clk));

  function automatic logic [226:0] read_row(int unsigned bank, int unsigned row);
    case (bank)
      0: return 227'(fhd_tb.dut.u_trie.g_level[0].u_level.u_bank.u_ram.backdoor_read(row));
      1: return 227'(fhd_tb.dut.u_trie.g_level[1].u_level.u_bank.u_ram.backdoor_read(row));
      2: return 227'(fhd_tb.dut.u_trie.g_level[2].u_level.u_bank.u_ram.backdoor_read(row));
      3: return 227'(fhd_tb.dut.u_trie.g_level[3].u_level.u_bank.u_ram.backdoor_read(row));
      4: return 227'(fhd_tb.dut.u_trie.g_level[4].u_level.u_bank.u_ram.backdoor_read(row));
      5: return 227'(fhd_tb.dut.u_trie.g_level[5].u_level.u_bank.u_ram.backdoor_read(row));
      6: return 227'(fhd_tb.dut.u_trie.g_level[6].u_level.u_bank.u_ram.backdoor_read(row));
      7: return 227'(fhd_tb.dut.u_trie.g_level[7].u_level.u_bank.u_ram.backdoor_read(row));
      8: return 227'(fhd_tb.dut.u_trie.g_level[8].u_level.u_bank.u_ram.backdoor_read(row));
      9: return 227'(fhd_tb.dut.u_trie.g_level[9].u_level.u_bank.u_ram.backdoor_read(row));
      10: return 227'(fhd_tb.dut.u_trie.g_level[10].u_level.u_bank.u_ram.backdoor_read(row));
      BackdoorResult: return 227'(fhd_tb.dut.u_res.u_result.u_ram.backdoor_read(row));
      default: return 227'(fhd_tb.dut.u_key.u_root.u_ram.backdoor_read(row));
    endcase
  endfunction

  function automatic void write_row(int unsigned bank, int unsigned row, logic [226:0] word);
    case (bank)
      0: fhd_tb.dut.u_trie.g_level[0].u_level.u_bank.u_ram.backdoor_write(row, word);
      1: fhd_tb.dut.u_trie.g_level[1].u_level.u_bank.u_ram.backdoor_write(row, word);
      2: fhd_tb.dut.u_trie.g_level[2].u_level.u_bank.u_ram.backdoor_write(row, word);
      3: fhd_tb.dut.u_trie.g_level[3].u_level.u_bank.u_ram.backdoor_write(row, word);
      4: fhd_tb.dut.u_trie.g_level[4].u_level.u_bank.u_ram.backdoor_write(row, word);
      5: fhd_tb.dut.u_trie.g_level[5].u_level.u_bank.u_ram.backdoor_write(row, word);
      6: fhd_tb.dut.u_trie.g_level[6].u_level.u_bank.u_ram.backdoor_write(row, word);
      7: fhd_tb.dut.u_trie.g_level[7].u_level.u_bank.u_ram.backdoor_write(row, word);
      8: fhd_tb.dut.u_trie.g_level[8].u_level.u_bank.u_ram.backdoor_write(row, word);
      9: fhd_tb.dut.u_trie.g_level[9].u_level.u_bank.u_ram.backdoor_write(row, word);
      10: fhd_tb.dut.u_trie.g_level[10].u_level.u_bank.u_ram.backdoor_write(row, word);
      BackdoorResult: fhd_tb.dut.u_res.u_result.u_ram.backdoor_write(row, word);
      default: fhd_tb.dut.u_key.u_root.u_ram.backdoor_write(row, word);
    endcase
  endfunction

  // Checksum of every row of a bank, in row order
  function automatic longint checksum(int unsigned bank);
    int unsigned rows;
    longint sum;
    logic [255:0] word;
    rows = (bank < fhd_pkg::LEVELS) ? fhd_pkg::LEVEL_ROWS[bank]
        : (bank == BackdoorResult) ? fhd_pkg::RESULT_ROWS : fhd_pkg::ROOT_ROWS;
    sum = 64'hcbf2_9ce4_8422_2325;
    for (int unsigned row = 0; row < rows; row++) begin
      word = 256'(read_row(bank, row));
      for (int unsigned part = 0; part < 4; part++) begin
        sum = (sum ^ word[64*part+:64]) * 64'h100_0000_01b3;
      end
    end
    return sum;
  endfunction

  initial begin
    backdoor.request = 0;
    backdoor.served = 0;
    fhd_backdoor::hook = backdoor;
  end

  always @(posedge clk) begin
    if (backdoor.request != backdoor.served) begin
      case (backdoor.op)
        0: backdoor.rdata <= read_row(backdoor.bank, backdoor.row);
        1: write_row(backdoor.bank, backdoor.row, backdoor.wdata);
        default: backdoor.checksum <= checksum(backdoor.bank);
      endcase
      backdoor.served <= backdoor.request;
    end
  end
endmodule

bind fhd_tb fhd_tb_memory_backdoor u_memory_backdoor (.clk(clk));

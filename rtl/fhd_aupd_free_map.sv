// ACL bucket free map

module fhd_aupd_free_map
  import fhd_pkg::*;
  import fhd_aupd_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic     [ACL_BANKS-1:0]                  write,
    input  logic     [ACL_BANKS-1:0][ACL_INDEX_W-1:0] write_index,
    input  acl_row_t [ACL_BANKS-1:0]                  write_row,
    output logic     [ACL_BANKS-1:0][   ACL_ROWS-1:0] free
);

  // Reset marks every bucket free, because the sweep that follows zeroes every row. A bucket
  // stays free until a write fills both of its slots.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free <= '1;
    end else begin
      for (int unsigned b = 0; b < ACL_BANKS; b++) begin
        if (write[b]) begin
          free[b][write_index[b][ACL_ROW_SELECT_W-1:0]] <= !(write_row[b][0].valid && write_row[b][1].valid);
        end
      end
    end
  end

endmodule

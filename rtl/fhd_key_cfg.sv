// Tuple mask and range checker registers

module fhd_key_cfg
  import fhd_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          fhd_cfg_if.holder cfg
);

  tuple_cfg_t [ACL_TUPLES-1:0] tuples;
  range_cfg_t [    RANGES-1:0] ranges;

  // Apply writes, visible the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tuples <= '0;
      ranges <= '0;
    end else begin
      if (cfg.tuple_we) begin
        tuples[cfg.tuple_index] <= cfg.tuple_value;
      end
      if (cfg.range_we) begin
        ranges[cfg.range_index] <= cfg.range_value;
      end
    end
  end

  assign cfg.tuples = tuples;
  assign cfg.ranges = ranges;

endmodule

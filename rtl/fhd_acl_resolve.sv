// ACL priority resolve

module fhd_acl_resolve
  import fhd_pkg::*;
  import fhd_acl_pkg::*;
#(
    parameter int unsigned CANDIDATES = RESOLVE_CANDIDATES,
    parameter int unsigned LEVELS_PER_STAGE = LEVELS_PER_CYCLE
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  acl_candidate_t [CANDIDATES-1:0] candidates,
    output logic                            out_valid,
    output logic                            out_hit,
    output logic           [ RULE_ID_W-1:0] out_rule_id,
    output logic           [  ACTION_W-1:0] out_action
);

  localparam int unsigned DEPTH = $clog2(CANDIDATES);
  localparam int unsigned LEAVES = 1 << DEPTH;

  for (genvar level = 0; level <= DEPTH; level++) begin : g_level
    localparam int unsigned WIDTH = LEAVES >> level;

    acl_candidate_t [WIDTH-1:0] node;
    logic                       valid;

    if (level == 0) begin : g_leaf
      // Pad to a power of two with misses
      if (LEAVES > CANDIDATES) begin : g_pad
        assign node[LEAVES-1:CANDIDATES] = '0;
      end
      assign node[CANDIDATES-1:0] = candidates;
      assign valid = in_valid;
    end else begin : g_select
      acl_candidate_t [WIDTH-1:0] pick;

      // Prefer a hit, then the higher priority, then the lower rule ID
      for (genvar index = 0; index < WIDTH; index++) begin : g_pair
        acl_candidate_t first;
        acl_candidate_t second;
        logic           first_wins;

        assign first = g_level[level-1].node[2*index];
        assign second = g_level[level-1].node[2*index+1];
        assign first_wins = {first.hit, first.prio, ~first.rule_id}
            >= {second.hit, second.prio, ~second.rule_id};
        assign pick[index] = first_wins ? first : second;
      end

      // Register every second level and the root
      if ((level % LEVELS_PER_STAGE == 0) || (level == DEPTH)) begin : g_register
        always_ff @(posedge clk) begin
          if (!rst_n) begin
            valid <= 1'b0;
          end else begin
            valid <= g_level[level-1].valid;
          end
        end

        always_ff @(posedge clk) begin
          node <= pick;
        end
      end else begin : g_pass
        assign node  = pick;
        assign valid = g_level[level-1].valid;
      end
    end
  end

  // Clear the fields of a miss
  assign out_valid = g_level[DEPTH].valid;
  assign out_hit = g_level[DEPTH].node[0].hit;
  assign out_rule_id = out_hit ? g_level[DEPTH].node[0].rule_id : '0;
  assign out_action = out_hit ? g_level[DEPTH].node[0].action : '0;

endmodule

// Command dispatch and publish fence

module fhd_ctl_disp
  import fhd_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          pending,
    input  cmd_t          decoded,
    input  status_e       refusal,
    input  logic          to_route,
    input  logic          to_acl,
    output logic          take,
    input  logic          cpl_room,
    output logic          cpl_push,
    output cpl_t          cpl,
    output family_e       cpl_family,
    output logic          busy,
           fhd_cmd_if.ctl route_cmd,
           fhd_cmd_if.ctl acl_cmd
);

  localparam int unsigned FENCE_W = $clog2(PUBLISH_FENCE + 1);

  typedef enum logic [1:0] {
    DISP_IDLE,
    DISP_ISSUE,
    DISP_RUN
  } disp_state_e;

  localparam logic [DETAIL_W-1:0] CYCLES_MAX = '1;
  localparam logic [FENCE_W-1:0] FENCE_OPEN = FENCE_W'(PUBLISH_FENCE);

  disp_state_e                state;
  cmd_t                       current;
  logic                       on_route;
  logic                       engine_ready;
  logic                       engine_done;
  status_e                    engine_status;
  logic        [DETAIL_W-1:0] engine_detail;
  logic                       local_done;
  logic        [DETAIL_W-1:0] cycles;
  logic                       publish;
  logic        [ FENCE_W-1:0] fence_count;

  // Take a packet only when its completion has a place
  assign take = (state == DISP_IDLE) && pending && cpl_room;
  assign local_done = take && !to_route && !to_acl;

  // Select the engine of the running command
  assign engine_ready = on_route ? route_cmd.ready : acl_cmd.ready;
  assign engine_done = on_route ? route_cmd.done : acl_cmd.done;
  assign engine_status = on_route ? route_cmd.status : acl_cmd.status;
  assign engine_detail = on_route ? route_cmd.detail : acl_cmd.detail;

  // Sequence one command at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= DISP_IDLE;
    end else begin
      case (state)
        DISP_IDLE: begin
          if (take && (to_route || to_acl)) begin
            state <= DISP_ISSUE;
          end
        end
        DISP_ISSUE: begin
          if (engine_ready) begin
            state <= DISP_RUN;
          end
        end
        DISP_RUN: begin
          if (engine_done) begin
            state <= DISP_IDLE;
          end
        end
        default: state <= DISP_IDLE;
      endcase
    end
  end

  // Hold the command for the engine
  always_ff @(posedge clk) begin
    if (take) begin
      current <= decoded;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      on_route <= 1'b0;
    end else if (take) begin
      on_route <= to_route;
    end
  end

  // Count execution cycles from dispatch, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles <= '0;
    end else if (take) begin
      cycles <= '0;
    end else if ((state != DISP_IDLE) && (cycles != CYCLES_MAX)) begin
      cycles <= cycles + 1'b1;
    end
  end

  // Drive the engines
  assign route_cmd.valid = (state == DISP_ISSUE) && on_route;
  assign acl_cmd.valid   = (state == DISP_ISSUE) && !on_route;
  assign route_cmd.cmd   = current;
  assign acl_cmd.cmd     = current;

  // Build the completion
  always_comb begin
    cpl_push   = 1'b0;
    cpl        = '0;
    cpl_family = current.family;
    if (local_done) begin
      cpl_push   = 1'b1;
      cpl.opcode = decoded.opcode;
      cpl.tag    = decoded.tag;
      cpl.status = refusal;
      cpl_family = decoded.family;
    end else if ((state == DISP_RUN) && engine_done) begin
      cpl_push   = 1'b1;
      cpl.opcode = current.opcode;
      cpl.tag    = current.tag;
      cpl.status = engine_status;
      cpl.info   = {engine_detail, cycles};
    end
  end

  assign busy = (state != DISP_IDLE);

  // Time the fence from the last publishing write
  assign publish = route_cmd.publish || acl_cmd.publish;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_count <= FENCE_OPEN;
    end else if (publish) begin
      fence_count <= FENCE_W'(1);
    end else if (fence_count != FENCE_OPEN) begin
      fence_count <= fence_count + 1'b1;
    end
  end

  assign route_cmd.fence_open = (fence_count == FENCE_OPEN);
  assign acl_cmd.fence_open   = (fence_count == FENCE_OPEN);

endmodule

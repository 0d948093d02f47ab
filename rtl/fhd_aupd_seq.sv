// ACL and host command sequencer

module fhd_aupd_seq
  import fhd_pkg::*;
  import fhd_aupd_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         cmd_valid,
    input  logic                         fence_open,
    input  tuple_cfg_t  [ACL_TUPLES-1:0] tuples,
    input  logic        [   TUPLE_W-1:0] cmd_tuple,
    input  family_e                      cmd_family,
    input  logic                         cmd_enable,
    // The three host opcodes are told apart only by the row builder, hence the waiver
    /* verilator lint_off UNUSEDSIGNAL */
    input  aupd_op_t                     op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         host_hash_valid,
    input  logic                         scan_valid,
    input  logic        [ ACL_BANKS-1:0] acl_target,
    input  logic        [ ACL_BANKS-1:0] acl_ack,
    input  logic        [ ACL_BANKS-1:0] acl_rvalid,
    input  logic        [ HOST_WAYS-1:0] host_ack,
    input  logic        [ HOST_WAYS-1:0] host_rvalid,
    input  logic                         stash_ack,
    input  logic                         found,
    input  logic                         slot_free,
    input  logic                         in_table,
    input  logic                         place_way,
    input  logic                         refill_here,
    input  logic                         search_finished,
    input  logic                         search_found,
    input  logic                         stash_free_found,
    input  logic                         path_way,
    input  logic                         path_root,
    output aupd_state_e                  state,
    output logic                         acl_hash_start,
    output logic                         host_hash_start,
    output logic        [ ACL_BANKS-1:0] acl_read_pending,
    output logic        [ ACL_BANKS-1:0] acl_write_pending,
    output logic        [ HOST_WAYS-1:0] host_read_pending,
    output logic        [ HOST_WAYS-1:0] host_write_pending,
    output logic                         publishing,
    output logic                         refill,
    output logic                         write_open,
    output logic        [ ACL_BANKS-1:0] acl_search,
    output logic        [ HOST_WAYS-1:0] host_search,
    output logic                         cmd_publish,
    output logic                         tuple_we,
    output logic                         range_we,
    output logic                         stash_wr_req,
    output logic                         stash_wr_ack,
    output logic                         search_start,
    output logic                         path_next,
    output logic                         cmd_ready,
    output logic                         cmd_done,
    output logic                         rule_family_bad,
    output logic                         mask_bad,
    output logic                         mask_busy
);

  localparam int unsigned RULE_COUNT_W = $clog2(
      ACL_ROWS * ACL_WAYS * ACL_SLOTS + STASH_ENTRIES + 1
  );
  localparam int unsigned DRAIN_W = $clog2(ACL_DRAIN + 1);
  localparam logic [DRAIN_W-1:0] DRAIN_FIRST = DRAIN_W'(ACL_DRAIN);

  aupd_state_e                                    state_q;
  logic                                           acl_hash_start_q;
  logic                                           host_hash_start_q;
  logic        [ ACL_BANKS-1:0]                   acl_read_pending_q;
  logic        [ ACL_BANKS-1:0]                   acl_outstanding_q;
  logic        [ ACL_BANKS-1:0]                   acl_write_pending_q;
  logic        [ HOST_WAYS-1:0]                   host_read_pending_q;
  logic        [ HOST_WAYS-1:0]                   host_outstanding_q;
  logic        [ HOST_WAYS-1:0]                   host_write_pending_q;
  logic                                           stash_pending_q;
  logic                                           publishing_q;
  logic                                           refill_q;
  logic                                           fence_q;
  logic                                           publish_q;
  logic                                           tuple_we_q;
  logic                                           range_we_q;
  logic        [ ACL_BANKS-1:0]                   acl_search_q;
  logic        [ HOST_WAYS-1:0]                   host_search_q;
  logic        [   DRAIN_W-1:0]                   drain_count_q;
  logic        [ACL_TUPLES-1:0][RULE_COUNT_W-1:0] rule_count_q;

  // Look up the named tuple and its pair
  logic        [   TUPLE_W-1:0]                   lower_tuple;
  logic        [   TUPLE_W-1:0]                   upper_tuple;
  logic                                           claimed;
  logic                                           mask_wide;

  assign lower_tuple = {cmd_tuple[TUPLE_W-1:1], 1'b0};
  assign upper_tuple = {cmd_tuple[TUPLE_W-1:1], 1'b1};
  assign claimed = cmd_tuple[0] && tuples[lower_tuple].valid &&
      (tuples[lower_tuple].family == FAMILY_V6);

  assign rule_family_bad = !tuples[cmd_tuple].valid || (tuples[cmd_tuple].family != cmd_family) ||
      claimed;

  assign mask_wide = cmd_enable && (cmd_family == FAMILY_V6);
  assign mask_bad = (mask_wide && cmd_tuple[0]) || claimed;
  assign mask_busy = (rule_count_q[cmd_tuple] != '0) ||
      (mask_wide && (tuples[upper_tuple].valid || (rule_count_q[upper_tuple] != '0)));

  // Publish on the single write that lookups can tell apart. The fence and the publish pulse
  // are registered here because a bank acknowledge already crosses two unit boundaries on its
  // way in. The control unit therefore sees the publish one cycle after the grant, as late as
  // the completion, and the fence register drops with that pulse so that it never shows open
  // after a closing publish.
  logic write_last;
  logic table_publish;
  logic config_write;

  assign write_last = ((acl_write_pending_q != '0) || (host_write_pending_q != '0)) &&
      ((acl_write_pending_q & ~acl_ack) == '0) && ((host_write_pending_q & ~host_ack) == '0);
  assign write_open = fence_q || !publishing_q;
  assign stash_wr_req = stash_pending_q && write_open;
  assign stash_wr_ack = stash_ack && stash_pending_q;
  assign table_publish = publishing_q && ((|(acl_ack & acl_write_pending_q)) ||
      (|(host_ack & host_write_pending_q)) || stash_wr_ack);
  assign config_write = (state_q == S_CONFIG) && fence_q && (op.tuple_mask || op.range_write);
  assign tuple_we = tuple_we_q;
  assign range_we = range_we_q;
  assign cmd_publish = publish_q;

  assign search_start = (state_q == S_PLACE) && op.insert && !found && !slot_free;
  assign path_next = (state_q == S_MOVE_STEP);
  assign acl_search = acl_search_q;
  assign host_search = host_search_q;

  assign cmd_ready = (state_q == S_IDLE);
  assign cmd_done = (state_q == S_FINISH);

  // Sequence the command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      acl_hash_start_q <= 1'b0;
      host_hash_start_q <= 1'b0;
      acl_read_pending_q <= '0;
      acl_outstanding_q <= '0;
      acl_write_pending_q <= '0;
      host_read_pending_q <= '0;
      host_outstanding_q <= '0;
      host_write_pending_q <= '0;
      stash_pending_q <= 1'b0;
      publishing_q <= 1'b0;
      refill_q <= 1'b0;
      fence_q <= 1'b0;
      publish_q <= 1'b0;
      tuple_we_q <= 1'b0;
      range_we_q <= 1'b0;
      acl_search_q <= '0;
      host_search_q <= '0;
      drain_count_q <= '0;
      rule_count_q <= '0;
    end else begin
      fence_q <= fence_open && !publish_q;
      publish_q <= table_publish || config_write;
      tuple_we_q <= config_write && op.tuple_mask;
      range_we_q <= config_write && op.range_write;
      acl_hash_start_q <= 1'b0;
      host_hash_start_q <= 1'b0;
      acl_read_pending_q <= acl_read_pending_q & ~acl_ack;
      acl_outstanding_q <= acl_outstanding_q & ~acl_rvalid;
      acl_write_pending_q <= acl_write_pending_q & ~acl_ack;
      host_read_pending_q <= host_read_pending_q & ~host_ack;
      host_outstanding_q <= host_outstanding_q & ~host_rvalid;
      host_write_pending_q <= host_write_pending_q & ~host_ack;
      if (stash_wr_ack) begin
        stash_pending_q <= 1'b0;
      end

      // Count rules as they become visible or vanish
      if (table_publish && op.acl_insert) begin
        rule_count_q[cmd_tuple] <= rule_count_q[cmd_tuple] + 1'b1;
      end else if (table_publish && op.acl_delete) begin
        rule_count_q[cmd_tuple] <= rule_count_q[cmd_tuple] - 1'b1;
      end

      case (state_q)
        S_IDLE: begin
          if (cmd_valid) begin
            state_q <= S_CHECK;
          end
        end

        S_CHECK: begin
          if (op.acl_insert || op.acl_delete) begin
            if (rule_family_bad) begin
              state_q <= S_FINISH;
            end else begin
              acl_hash_start_q <= 1'b1;
              state_q <= S_HASH;
            end
          end else if (op.host) begin
            host_hash_start_q <= 1'b1;
            state_q <= S_HASH;
          end else if (op.tuple_mask) begin
            state_q <= (mask_bad || mask_busy) ? S_FINISH : S_CONFIG;
          end else if (op.range_write) begin
            state_q <= S_CONFIG;
          end else begin
            state_q <= S_FINISH;
          end
        end

        S_HASH: begin
          if (op.host && host_hash_valid) begin
            host_read_pending_q <= '1;
            host_outstanding_q <= '1;
            state_q <= S_READ;
          end else if (!op.host && scan_valid) begin
            acl_read_pending_q <= acl_target;
            acl_outstanding_q <= acl_target;
            state_q <= S_READ;
          end
        end

        S_READ: begin
          if ((acl_outstanding_q & ~acl_rvalid) == '0 && (host_outstanding_q & ~host_rvalid) == '0) begin
            state_q <= S_MATCH;
          end
        end

        S_MATCH: begin
          state_q <= S_PLACE;
        end

        S_PLACE: begin
          refill_q <= refill_here;
          if (op.insert ? found : !found) begin
            state_q <= S_FINISH;
          end else if (op.insert ? slot_free : in_table) begin
            publishing_q <= 1'b1;
            if (op.host) begin
              host_write_pending_q <= place_way ? 2'b10 : 2'b01;
            end else begin
              acl_write_pending_q <= acl_target & (place_way ? ~WAY0_BANKS : WAY0_BANKS);
            end
            state_q <= S_WRITE;
          end else if (op.insert) begin
            acl_search_q <= op.host ? '0 : acl_target;
            host_search_q <= op.host ? '1 : '0;
            state_q <= S_SEARCH;
          end else begin
            publishing_q <= 1'b1;
            stash_pending_q <= 1'b1;
            state_q <= S_STASH;
          end
        end

        // Fall back to the stash, or refuse, when no path was found
        S_SEARCH: begin
          if (search_finished) begin
            acl_search_q  <= '0;
            host_search_q <= '0;
            if (search_found) begin
              state_q <= S_MOVE_READ;
            end else if (op.acl_insert && stash_free_found) begin
              publishing_q <= 1'b1;
              stash_pending_q <= 1'b1;
              state_q <= S_STASH;
            end else begin
              state_q <= S_FINISH;
            end
          end
        end

        // Read the bucket to write and the bucket its new entry comes from
        S_MOVE_READ: begin
          if (op.host) begin
            host_read_pending_q <= HOST_WAYS'(1) << path_way;
            host_outstanding_q  <= HOST_WAYS'(1) << path_way;
            if (!path_root) begin
              host_read_pending_q <= '1;
              host_outstanding_q  <= '1;
            end
          end else begin
            acl_read_pending_q <= acl_target & (WAY_BANKS[path_way] |
                (path_root ? '0 : WAY_BANKS[!path_way]));
            acl_outstanding_q <= acl_target & (WAY_BANKS[path_way] |
                (path_root ? '0 : WAY_BANKS[!path_way]));
          end
          state_q <= S_MOVE_WAIT;
        end

        S_MOVE_WAIT: begin
          if ((acl_outstanding_q & ~acl_rvalid) == '0 && (host_outstanding_q & ~host_rvalid) == '0) begin
            state_q <= S_MOVE_BUILD;
          end
        end

        // Only the write of the new entry at the root publishes
        S_MOVE_BUILD: begin
          publishing_q <= path_root;
          if (op.host) begin
            host_write_pending_q <= HOST_WAYS'(1) << path_way;
          end else begin
            acl_write_pending_q <= acl_target & WAY_BANKS[path_way];
          end
          state_q <= S_MOVE_WRITE;
        end

        S_MOVE_WRITE: begin
          if (write_last) begin
            state_q <= path_root ? S_FINISH : S_MOVE_STEP;
          end
        end

        // Step the walk one bucket towards the root
        S_MOVE_STEP: begin
          state_q <= S_MOVE_READ;
        end

        // Refill the slot that a delete freed from the stash, writing the table before clearing
        // the stash entry so that the rule stays findable
        S_WRITE: begin
          if (write_last) begin
            if (refill_q) begin
              publishing_q <= 1'b0;
              state_q <= S_REFILL_BUILD;
            end else begin
              state_q <= S_FINISH;
            end
          end
        end

        // Write the same banks again once the row builder holds the refilled rows
        S_REFILL_BUILD: begin
          acl_write_pending_q <= acl_target & (place_way ? ~WAY0_BANKS : WAY0_BANKS);
          state_q <= S_REFILL;
        end

        S_REFILL: begin
          if (write_last) begin
            stash_pending_q <= 1'b1;
            state_q <= S_STASH;
          end
        end

        S_STASH: begin
          if (stash_wr_ack) begin
            state_q <= S_FINISH;
          end
        end

        // Write the configuration in the next cycle, together with the publish pulse. A range
        // checker write needs no drain and completes after its write.
        S_CONFIG: begin
          if (config_write) begin
            drain_count_q <= op.tuple_mask ? DRAIN_FIRST : '0;
            state_q <= S_DRAIN;
          end
        end

        S_DRAIN: begin
          if (drain_count_q == '0) begin
            state_q <= S_FINISH;
          end else begin
            drain_count_q <= drain_count_q - 1'b1;
          end
        end

        S_FINISH: begin
          publishing_q <= 1'b0;
          refill_q <= 1'b0;
          state_q <= S_IDLE;
        end

        default: begin
          state_q <= S_IDLE;
        end
      endcase
    end
  end

  assign state = state_q;
  assign acl_hash_start = acl_hash_start_q;
  assign host_hash_start = host_hash_start_q;
  assign acl_read_pending = acl_read_pending_q;
  assign acl_write_pending = acl_write_pending_q;
  assign host_read_pending = host_read_pending_q;
  assign host_write_pending = host_write_pending_q;
  assign publishing = publishing_q;
  assign refill = refill_q;

endmodule

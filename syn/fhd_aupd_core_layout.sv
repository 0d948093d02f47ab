// Sequencer, hashes and port drive of the ACL update unit with flat ports

module fhd_aupd_core_layout
  import fhd_pkg::*;
  import fhd_aupd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ACL command link
    input  logic cmd_valid,
    output logic cmd_ready,
    output logic cmd_done,
    input  logic cmd_fence_open,
    output logic cmd_publish,

    // Tuple mask and range checker writes
    output logic                                                  cfg_tuple_we,
    output logic [           TUPLE_W-1:0]                         cfg_tuple_index,
    output logic [$bits(tuple_cfg_t)-1:0]                         cfg_tuple_value,
    output logic                                                  cfg_range_we,
    output logic [     RANGE_INDEX_W-1:0]                         cfg_range_index,
    output logic [$bits(range_cfg_t)-1:0]                         cfg_range_value,
    input  logic [        ACL_TUPLES-1:0][$bits(tuple_cfg_t)-1:0] cfg_tuples,

    // ACL bank requests
    output logic [ACL_BANKS-1:0]                  acl_port_req,
    output logic [ACL_BANKS-1:0]                  acl_port_we,
    output logic [ACL_BANKS-1:0][ACL_INDEX_W-1:0] acl_port_addr,
    output logic [ACL_BANKS-1:0][  ACL_ROW_W-1:0] acl_port_wdata,
    input  logic [ACL_BANKS-1:0]                  acl_port_ack,
    input  logic [ACL_BANKS-1:0]                  acl_port_rvalid,

    // Host table requests
    output logic [HOST_WAYS-1:0]                   host_port_req,
    output logic [HOST_WAYS-1:0]                   host_port_we,
    output logic [HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_port_addr,
    output logic [HOST_WAYS-1:0][  HOST_ROW_W-1:0] host_port_wdata,
    input  logic [HOST_WAYS-1:0]                   host_port_ack,
    input  logic [HOST_WAYS-1:0]                   host_port_rvalid,

    // Stash write port
    output logic                            stash_wr_req,
    output logic [       STASH_INDEX_W-1:0] stash_wr_index,
    output logic [$bits(stash_entry_t)-1:0] stash_wr_entry,
    input  logic                            stash_wr_ack,

    // Captured command, rows and decisions from the row store
    input logic [             VRF_W-1:0]                                  cmd_vrf,
    input logic [   $bits(family_e)-1:0]                                  cmd_family,
    input logic [            ADDR_W-1:0]                                  cmd_addr,
    input logic [           TUPLE_W-1:0]                                  cmd_tuple,
    input logic                                                           cmd_enable,
    input logic [  $bits(acl_key_t)-1:0]                                  cmd_mask,
    input logic [     RANGE_INDEX_W-1:0]                                  cmd_range_index,
    input logic [$bits(range_cfg_t)-1:0]                                  cmd_range,
    input logic [  $bits(aupd_op_t)-1:0]                                  op,
    input logic                                                           wide,
    input logic [ $bits(acl_rule_t)-1:0]                                  rule,
    input logic [         ACL_BANKS-1:0]                                  acl_target,
    input logic [          ACL_WAYS-1:0][ ACL_INDEX_W-1:0]                acl_bucket,
    input logic [         HOST_WAYS-1:0][HOST_INDEX_W-1:0]                host_bucket,
    input logic                                                           stash_free_found,
    input logic [     STASH_INDEX_W-1:0]                                  stash_index,
    input logic                                                           stash_clear,
    input logic [          ACL_WAYS-1:0][             1:0][ACL_ROW_W-1:0] acl_rows,
    input logic [         HOST_WAYS-1:0][  HOST_ROW_W-1:0]                host_rows,
    input logic [                   1:0][   ACL_ROW_W-1:0]                acl_write_rows,
    input logic [        HOST_ROW_W-1:0]                                  host_write_row,
    input logic                                                           found,
    input logic                                                           slot_free,
    input logic                                                           in_table,
    input logic                                                           place_way,
    input logic                                                           refill_here,

    // Step and checks to the row store
    output logic [$bits(aupd_state_e)-1:0] state,
    output logic                           rule_family_bad,
    output logic                           mask_bad,
    output logic                           mask_busy,

    // Buckets of the hashed keys
    output logic                                   acl_hash_start,
    output logic                                   acl_hash_valid,
    output logic [ ACL_WAYS-1:0][ ACL_INDEX_W-1:0] acl_hash_bucket,
    output logic                                   host_hash_valid,
    output logic [HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_hash_bucket,

    // Path search
    output logic                                 search_start,
    output logic                                 path_next,
    input  logic [SEARCH_WAYS-1:0]               search_read_req,
    input  logic [SEARCH_WAYS-1:0][BUCKET_W-1:0] search_read_index,
    input  logic                                 job_valid,
    input  logic                                 job_way,
    input  logic                                 job_slot,
    input  logic                                 search_finished,
    input  logic                                 search_found,
    input  logic                                 path_way,
    input  logic                                 path_root,
    input  logic [SEARCH_WAYS-1:0][BUCKET_W-1:0] move_index,

    // Stash search
    input logic scan_valid
);

  family_e                           command_family;
  aupd_op_t                          op_q;
  acl_rule_t                         rule_q;
  tuple_cfg_t  [ACL_TUPLES-1:0]      tuples;
  acl_row_t    [  ACL_WAYS-1:0][1:0] rows_acl;
  host_row_t   [ HOST_WAYS-1:0]      rows_host;
  acl_row_t    [           1:0]      rows_acl_write;

  aupd_state_e                       state_value;
  logic                              host_hash_start;
  logic        [ ACL_BANKS-1:0]      acl_read_pending;
  logic        [ ACL_BANKS-1:0]      acl_write_pending;
  logic        [ HOST_WAYS-1:0]      host_read_pending;
  logic        [ HOST_WAYS-1:0]      host_write_pending;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              publishing;
  logic                              refill;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              write_open;
  logic        [ ACL_BANKS-1:0]      acl_search;
  logic        [ HOST_WAYS-1:0]      host_search;
  logic                              tuple_we;
  logic                              range_we;
  logic                              searching;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              stash_write_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              moving;

  // Take the packed ports apart
  assign command_family = family_e'(cmd_family);
  assign op_q = aupd_op_t'(op);
  assign rule_q = acl_rule_t'(rule);
  assign tuples = cfg_tuples;
  assign rows_acl = acl_rows;
  assign rows_host = host_rows;
  assign rows_acl_write = acl_write_rows;

  assign state = state_value;
  assign searching = (state_value == S_SEARCH);
  assign moving = (state_value == S_MOVE_READ) || (state_value == S_MOVE_WAIT) ||
      (state_value == S_MOVE_BUILD) || (state_value == S_MOVE_WRITE) ||
      (state_value == S_MOVE_STEP);

  // Select the key to hash, the new entry or the one the search just read. Only the key of a
  // displaced entry is hashed.
  /* verilator lint_off UNUSEDSIGNAL */
  acl_rule_t job_rule;
  /* verilator lint_on UNUSEDSIGNAL */
  acl_key_t acl_hash_in;
  logic acl_hash_in_valid;
  logic [HOST_HASH_IN_W-1:0] host_hash_in;
  logic host_hash_in_valid;

  always_comb begin
    if (wide) begin
      job_rule = unpack_v6_rule(rows_acl[job_way][1][job_slot].payload,
                                rows_acl[job_way][0][job_slot].payload);
    end else begin
      job_rule = unpack_v4_rule(rows_acl[job_way][0][job_slot].payload);
    end
  end

  assign acl_hash_in = searching ? job_rule.key : rule_q.key;
  assign acl_hash_in_valid = acl_hash_start || (searching && !op_q.host && job_valid);
  assign host_hash_in = searching ?
      {rows_host[job_way][job_slot].vrf, rows_host[job_way][job_slot].addr} :
      {cmd_vrf, cmd_addr};
  assign host_hash_in_valid = host_hash_start || (searching && op_q.host && job_valid);

  // Hash the masked key and the host key
  fhd_aupd_hash #(
      .IN_W(ACL_KEY_W),
      .INDEX_W(ACL_INDEX_W),
      .SHIFT(ACL_BUCKET_SHIFT),
      .WAY0(fhd_h3_pkg::H3_ACL_WAY0),
      .WAY1(fhd_h3_pkg::H3_ACL_WAY1)
  ) u_acl_hash (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(acl_hash_in_valid),
      .in_data(acl_hash_in),
      .out_valid(acl_hash_valid),
      .bucket(acl_hash_bucket)
  );

  fhd_aupd_hash #(
      .IN_W(HOST_HASH_IN_W),
      .INDEX_W(HOST_INDEX_W),
      .SHIFT(HOST_BUCKET_SHIFT),
      .WAY0(fhd_h3_pkg::H3_HOST_WAY0),
      .WAY1(fhd_h3_pkg::H3_HOST_WAY1)
  ) u_host_hash (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(host_hash_in_valid),
      .in_data(host_hash_in),
      .out_valid(host_hash_valid),
      .bucket(host_hash_bucket)
  );

  // Sequence the command
  fhd_aupd_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .fence_open(cmd_fence_open),
      .tuples(tuples),
      .cmd_tuple(cmd_tuple),
      .cmd_family(command_family),
      .cmd_enable(cmd_enable),
      .op(op_q),
      .host_hash_valid(host_hash_valid),
      .scan_valid(scan_valid),
      .acl_target(acl_target),
      .acl_ack(acl_port_ack),
      .acl_rvalid(acl_port_rvalid),
      .host_ack(host_port_ack),
      .host_rvalid(host_port_rvalid),
      .stash_ack(stash_wr_ack),
      .found(found),
      .slot_free(slot_free),
      .in_table(in_table),
      .place_way(place_way),
      .refill_here(refill_here),
      .search_finished(search_finished),
      .search_found(search_found),
      .stash_free_found(stash_free_found),
      .path_way(path_way),
      .path_root(path_root),
      .state(state_value),
      .acl_hash_start(acl_hash_start),
      .host_hash_start(host_hash_start),
      .acl_read_pending(acl_read_pending),
      .acl_write_pending(acl_write_pending),
      .host_read_pending(host_read_pending),
      .host_write_pending(host_write_pending),
      .publishing(publishing),
      .refill(refill),
      .write_open(write_open),
      .acl_search(acl_search),
      .host_search(host_search),
      .cmd_publish(cmd_publish),
      .tuple_we(tuple_we),
      .range_we(range_we),
      .stash_wr_req(stash_wr_req),
      .stash_wr_ack(stash_write_done),
      .search_start(search_start),
      .path_next(path_next),
      .cmd_ready(cmd_ready),
      .cmd_done(cmd_done),
      .rule_family_bad(rule_family_bad),
      .mask_bad(mask_bad),
      .mask_busy(mask_busy)
  );

  // Drive the bank requests
  for (genvar bank = 0; bank < ACL_BANKS; bank++) begin : g_acl_request
    assign acl_port_req[bank] = acl_read_pending[bank] ||
        (acl_search[bank] && search_read_req[bank%ACL_WAYS]) ||
        (acl_write_pending[bank] && write_open);
    assign acl_port_we[bank] = acl_write_pending[bank];
    assign acl_port_addr[bank] = searching ? ACL_INDEX_W'(search_read_index[bank%ACL_WAYS]) :
        (moving ? ACL_INDEX_W'(move_index[bank%ACL_WAYS]) : acl_bucket[bank%ACL_WAYS]);
    assign acl_port_wdata[bank] = ACL_ROW_W'(rows_acl_write[wide?((bank/ACL_WAYS)%2) : 0]);
  end

  for (genvar way = 0; way < HOST_WAYS; way++) begin : g_host_request
    assign host_port_req[way] = host_read_pending[way] ||
        (host_search[way] && search_read_req[way]) ||
        (host_write_pending[way] && write_open);
    assign host_port_we[way] = host_write_pending[way];
    assign host_port_addr[way] = searching ? search_read_index[way] :
        (moving ? move_index[way] : host_bucket[way]);
    assign host_port_wdata[way] = host_write_row;
  end

  // Write the stash and the configuration
  stash_entry_t stash_entry;
  tuple_cfg_t   tuple_value;

  assign stash_entry = stash_clear ? '0 : '{
          valid: 1'b1,
          tuple: cmd_tuple,
          bucket: acl_bucket,
          mask: tuples[cmd_tuple].mask,
          rule: rule_q
      };
  assign stash_wr_entry = stash_entry;
  assign stash_wr_index = stash_index;

  assign tuple_value = cmd_enable ?
      '{valid: 1'b1, family: command_family, mask: acl_key_t'(cmd_mask)}
      : '0;

  assign cfg_tuple_we = tuple_we;
  assign cfg_tuple_index = cmd_tuple;
  assign cfg_tuple_value = tuple_value;
  assign cfg_range_we = range_we;
  assign cfg_range_index = cmd_range_index;
  assign cfg_range_value = cmd_range;

endmodule

// Testbench view of the ACL update engine harness

interface fhd_aupd_tb_if;
  import fhd_pkg::*;

  logic                                                  clk;
  logic                                                  rst_n;
  longint unsigned                                       cycle;
  logic            [      PHASE_W-1:0]                   phase;
  logic                                                  sweep;

  // Command port
  logic                                                  cmd_valid;
  cmd_t                                                  cmd;
  logic                                                  cmd_ready;
  logic                                                  cmd_done;
  status_e                                               status;
  logic            [     DETAIL_W-1:0]                   detail;
  logic                                                  publish;
  int unsigned                                           publish_count;
  longint unsigned                                       publish_cycle;

  // Table read-back through the lookup ports, one row per way
  logic                                                  peek_acl_en;
  logic            [     ACL_WAYS-1:0][ ACL_INDEX_W-1:0] peek_acl_addr;
  acl_row_t        [    ACL_BANKS-1:0]                   acl_rdata;
  logic                                                  peek_host_en;
  logic            [    HOST_WAYS-1:0][HOST_INDEX_W-1:0] peek_host_addr;
  host_row_t       [    HOST_WAYS-1:0]                   host_rdata;

  // Table writes seen on the update ports, in the cycle of their grant
  logic            [    ACL_BANKS-1:0]                   acl_write;
  logic            [    ACL_BANKS-1:0][ ACL_INDEX_W-1:0] acl_write_addr;
  acl_row_t        [    ACL_BANKS-1:0]                   acl_write_data;
  logic            [    HOST_WAYS-1:0]                   host_write;
  logic            [    HOST_WAYS-1:0][HOST_INDEX_W-1:0] host_write_addr;
  host_row_t       [    HOST_WAYS-1:0]                   host_write_data;

  // Stash, configuration and statistics
  stash_entry_t    [STASH_ENTRIES-1:0]                   stash;
  tuple_cfg_t      [   ACL_TUPLES-1:0]                   tuples;
  range_cfg_t      [       RANGES-1:0]                   ranges;
  logic            [STASH_COUNT_W-1:0]                   stash_used;
endinterface

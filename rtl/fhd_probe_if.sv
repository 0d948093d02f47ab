// ACL probe, valid at OFS_PROBE

interface fhd_probe_if;
  import fhd_pkg::*;

  logic                                   valid;
  acl_key_t                               key;
  logic [ACL_TUPLES-1:0]                  tuple_active;
  logic [RANGES-1:0]                      range_hit;
  logic [ACL_BANKS-1:0][ACL_INDEX_W-1:0]  bucket;

  modport keygen(output valid, key, tuple_active, range_hit, bucket);
  modport acl(input valid, key, tuple_active, range_hit, bucket);
endinterface

// ACL verdict, valid at OFS_MERGE

interface fhd_acl_out_if;
  import fhd_pkg::*;

  logic                 valid;
  logic                 hit;
  logic [RULE_ID_W-1:0] rule_id;
  logic [ACTION_W-1:0]  action;

  modport acl(output valid, hit, rule_id, action);
  modport res(input valid, hit, rule_id, action);
endinterface

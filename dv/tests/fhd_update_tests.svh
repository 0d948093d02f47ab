// Update path tests

`include "dv/tests/fhd_update_base.svh"
`include "dv/tests/fhd_update_route.svh"
`include "dv/tests/fhd_update_acl.svh"
`include "dv/tests/fhd_update_reset.svh"

function automatic fhd_test_base fhd_update_tests_create(string name);
  case (name)
    "update_same_prefix": begin
      fhd_test_update_same_prefix test = new();
      return test;
    end
    "update_route_neighbours": begin
      fhd_test_update_route_neighbours test = new();
      return test;
    end
    "update_host_back_to_back": begin
      fhd_test_update_host_back_to_back test = new();
      return test;
    end
    "update_acl_same_rule": begin
      fhd_test_update_acl_same_rule test = new();
      return test;
    end
    "update_acl_moves_stash": begin
      fhd_test_update_acl_moves_stash test = new();
      return test;
    end
    "update_tuple_after_insert": begin
      fhd_test_update_tuple_after_insert test = new();
      return test;
    end
    "update_first_cycle": begin
      fhd_test_update_first_cycle test = new();
      return test;
    end
    default: return null;
  endcase
endfunction

// Test selection

`include "dv/tests/fhd_cov_tests.svh"
`include "dv/tests/fhd_alloc_merge_tests.svh"
`include "dv/tests/fhd_update_tests.svh"

function automatic fhd_test_base fhd_test_create(string name);
  case (name)
    "smoke": begin
      fhd_test_smoke test = new();
      return test;
    end
    "random": begin
      fhd_test_random test = new();
      return test;
    end
    "linerate": begin
      fhd_test_linerate test = new();
      return test;
    end
    "registers": begin
      fhd_test_registers test = new();
      return test;
    end
    "acl_fill": begin
      fhd_test_acl_fill test = new();
      return test;
    end
    default: begin
      fhd_test_base test = fhd_directed_create(name);
      if (test == null) test = fhd_route_tests_create(name);
      if (test == null) test = fhd_cuckoo_tests_create(name);
      if (test == null) test = fhd_capacity_create(name);
      if (test == null) test = fhd_cov_tests_create(name);
      if (test == null) test = fhd_soak_create(name);
      if (test == null) test = fhd_alloc_merge_create(name);
      if (test == null) test = fhd_update_tests_create(name);
      return test;
    end
  endcase
endfunction

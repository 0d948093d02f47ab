// Tests for the coverage target's cover points

`include "dv/tests/fhd_cov_routes.svh"
`include "dv/tests/fhd_cov_stash.svh"
`include "dv/tests/fhd_cov_cuckoo.svh"

function automatic fhd_test_base fhd_cov_tests_create(string name);
  case (name)
    "cov_routes": begin
      fhd_test_cov_routes test = new();
      return test;
    end
    "cov_stash": begin
      fhd_test_cov_stash test = new();
      return test;
    end
    "cov_cuckoo": begin
      fhd_test_cov_cuckoo test = new();
      return test;
    end
    default: return null;
  endcase
endfunction

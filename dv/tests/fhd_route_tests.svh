// Route update tests

`include "dv/tests/fhd_route_base.svh"
`include "dv/tests/fhd_route_exhaustive.svh"
`include "dv/tests/fhd_route_corners.svh"
`include "dv/tests/fhd_route_alloc.svh"
`include "dv/tests/fhd_route_churn.svh"
`include "dv/tests/fhd_route_latency.svh"

function automatic fhd_test_base fhd_route_tests_create(string name);
  case (name)
    "route_exhaustive": begin
      fhd_route_exhaustive test = new();
      return test;
    end
    "route_corners": begin
      fhd_route_corners test = new();
      return test;
    end
    "route_alloc_limits": begin
      fhd_route_alloc_limits test = new();
      return test;
    end
    "route_churn": begin
      fhd_route_churn test = new();
      return test;
    end
    "route_latency": begin
      fhd_route_latency test = new();
      return test;
    end
    default: return null;
  endcase
endfunction

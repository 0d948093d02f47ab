// Directed tests

`include "dv/tests/fhd_directed_base.svh"
`include "dv/tests/fhd_directed_routes.svh"
`include "dv/tests/fhd_directed_acl.svh"
`include "dv/tests/fhd_directed_refusals.svh"
`include "dv/tests/fhd_directed_flow.svh"
`include "dv/tests/fhd_directed_full.svh"
`include "dv/tests/fhd_directed_order.svh"
`include "dv/tests/fhd_directed_bus.svh"
`include "dv/tests/fhd_directed_defer.svh"
`include "dv/tests/fhd_directed_reset.svh"
`include "dv/tests/fhd_directed_reset_short.svh"

function automatic fhd_test_base fhd_directed_create(string name);
  case (name)
    "boundary_routes": begin
      fhd_test_boundary_routes test = new();
      return test;
    end
    "host_vs_prefix": begin
      fhd_test_host_vs_prefix test = new();
      return test;
    end
    "acl_ranges": begin
      fhd_test_acl_ranges test = new();
      return test;
    end
    "tuple_rules": begin
      fhd_test_tuple_rules test = new();
      return test;
    end
    "refusals": begin
      fhd_test_refusals test = new();
      return test;
    end
    "backpressure": begin
      fhd_test_backpressure test = new();
      return test;
    end
    "host_full": begin
      fhd_test_host_full test = new();
      return test;
    end
    "reset_traffic": begin
      fhd_test_reset_traffic test = new();
      return test;
    end
    "publish_fence": begin
      fhd_test_publish_fence test = new();
      return test;
    end
    "axil_waits": begin
      fhd_test_axil_waits test = new();
      return test;
    end
    "dispatch_wait": begin
      fhd_test_dispatch_wait test = new();
      return test;
    end
    "defer_stress": begin
      fhd_test_defer_stress test = new();
      return test;
    end
    "reset_pending": begin
      fhd_test_reset_pending test = new();
      return test;
    end
    "reset_one_cycle": begin
      fhd_test_reset_one_cycle test = new();
      return test;
    end
    "reset_one_cycle_traffic": begin
      fhd_test_reset_one_cycle_traffic test = new();
      return test;
    end
    default: return null;
  endcase
endfunction

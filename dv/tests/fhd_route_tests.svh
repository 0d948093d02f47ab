// Route update tests

`include "dv/tb/fhd_tb_coverage.svh"
`include "dv/tests/fhd_capacity_routes.svh"
`include "dv/tests/fhd_route_base.svh"
`include "dv/tests/fhd_route_step.svh"
`include "dv/tests/fhd_route_skip_base.svh"
`include "dv/tests/fhd_route_exhaustive.svh"
`include "dv/tests/fhd_route_corners.svh"
`include "dv/tests/fhd_route_alloc.svh"
`include "dv/tests/fhd_route_churn.svh"
`include "dv/tests/fhd_route_latency.svh"
`include "dv/tests/fhd_route_slash48.svh"
`include "dv/tests/fhd_route_exhaustive_v6.svh"
`include "dv/tests/fhd_route_wide.svh"
`include "dv/tests/fhd_route_wide_pending.svh"
`include "dv/tests/fhd_result_order.svh"
`include "dv/tests/fhd_alloc_reserve.svh"
`include "dv/tests/fhd_route_skip.svh"
`include "dv/tests/fhd_route_skip_full.svh"
`include "dv/tests/fhd_route_bad_row.svh"

function automatic fhd_test_base fhd_route_tests_create(string name);
  case (name)
    "route_bad_row": begin
      fhd_route_bad_row test = new();
      return test;
    end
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
    "route_slash48": begin
      fhd_route_slash48 test = new();
      return test;
    end
    "route_exhaustive_v6": begin
      fhd_route_exhaustive_v6 test = new();
      return test;
    end
    "route_wide_array": begin
      fhd_route_wide_array test = new();
      return test;
    end
    "route_wide_pending": begin
      fhd_route_wide_pending test = new();
      return test;
    end
    "result_order": begin
      fhd_result_order test = new();
      return test;
    end
    "alloc_reserve_refill": begin
      fhd_alloc_reserve_refill test = new();
      return test;
    end
    "alloc_check_first": begin
      fhd_alloc_check_first test = new();
      return test;
    end
    "route_skip_split": begin
      fhd_route_skip_split test = new();
      return test;
    end
    "route_skip_merge": begin
      fhd_route_skip_merge test = new();
      return test;
    end
    "route_skip_shapes": begin
      fhd_route_skip_shapes test = new();
      return test;
    end
    "route_skip_full": begin
      fhd_route_skip_full test = new();
      return test;
    end
    default: return null;
  endcase
endfunction

// Cuckoo table tests

`include "dv/tests/fhd_cuckoo_base.svh"
`include "dv/tests/fhd_cuckoo_fill.svh"
`include "dv/tests/fhd_cuckoo_full.svh"
`include "dv/tests/fhd_cuckoo_tuple.svh"
`include "dv/tests/fhd_cuckoo_order.svh"
`include "dv/tests/fhd_cuckoo_regs.svh"

function automatic fhd_test_base fhd_cuckoo_tests_create(string name);
  case (name)
    "acl_occupancy": begin
      fhd_test_acl_occupancy test = new();
      return test;
    end
    "cuckoo_findable": begin
      fhd_test_cuckoo_findable test = new();
      return test;
    end
    "cuckoo_full": begin
      fhd_test_cuckoo_full test = new();
      return test;
    end
    "acl_ranges_delete": begin
      fhd_test_acl_ranges_delete test = new();
      return test;
    end
    "tuple_change": begin
      fhd_test_tuple_change test = new();
      return test;
    end
    "acl_host_order": begin
      fhd_test_acl_host_order test = new();
      return test;
    end
    "regs_header": begin
      fhd_test_regs_header test = new();
      return test;
    end
    default: return null;
  endcase
endfunction

// Merging allocator tests

`include "dv/tests/fhd_alloc_merge_base.svh"
`include "dv/tests/fhd_alloc_merge.svh"
`include "dv/tests/fhd_alloc_merge_churn.svh"
`include "dv/tests/fhd_alloc_reserve_merge.svh"
`include "dv/tests/fhd_alloc_merge_fragment.svh"

function automatic fhd_test_base fhd_alloc_merge_create(string name);
  case (name)
    "alloc_merge_above", "alloc_merge_below", "alloc_merge_both", "alloc_merge_neither": begin
      fhd_alloc_merge_shapes test = new(name, name.substr(12, name.len() - 1));
      return test;
    end
    "alloc_merge_first": begin
      fhd_alloc_merge_first test = new();
      return test;
    end
    "alloc_merge_bump": begin
      fhd_alloc_merge_bump test = new();
      return test;
    end
    "alloc_merge_deferred": begin
      fhd_alloc_merge_deferred test = new(name, 1'b0);
      return test;
    end
    "alloc_merge_back_to_back": begin
      fhd_alloc_merge_deferred test = new(name, 1'b1);
      return test;
    end
    "alloc_merge_reserve": begin
      fhd_alloc_merge_reserve test = new();
      return test;
    end
    "alloc_merge_stale": begin
      fhd_alloc_merge_stale test = new();
      return test;
    end
    "alloc_merge_race": begin
      fhd_alloc_merge_race test = new();
      return test;
    end
    "alloc_merge_refused": begin
      fhd_alloc_merge_refused test = new();
      return test;
    end
    "alloc_merge_churn": begin
      fhd_alloc_merge_churn test = new();
      return test;
    end
    "alloc_merge_reset": begin
      fhd_alloc_merge_reset test = new();
      return test;
    end
    "alloc_merge_fragment": begin
      fhd_alloc_merge_fragment test = new();
      return test;
    end
    "alloc_reserve_merge": begin
      fhd_alloc_reserve_merge test = new();
      return test;
    end
    default: return null;
  endcase
endfunction

// Capacity tests

function automatic fhd_test_base fhd_capacity_create(string name);
  return null;
endfunction

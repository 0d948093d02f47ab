// Route update tests

function automatic fhd_test_base fhd_route_tests_create(string name);
  return null;
endfunction

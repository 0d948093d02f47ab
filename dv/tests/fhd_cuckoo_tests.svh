// Cuckoo table tests

function automatic fhd_test_base fhd_cuckoo_tests_create(string name);
  return null;
endfunction

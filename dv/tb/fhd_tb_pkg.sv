// Testbench package

`include "dv/tb/fhd_tb_if.svh"

package fhd_tb_pkg;
  `include "dv/tb/fhd_tb_types.svh"
  `include "dv/tb/fhd_tb_random.svh"
  `include "dv/tb/fhd_tb_command.svh"
  `include "dv/tb/fhd_tb_model.svh"
  `include "dv/tb/fhd_tb_scoreboard.svh"
  `include "dv/tb/fhd_tb_keygen.svh"
  `include "dv/tb/fhd_tb_agents.svh"
  `include "dv/tb/fhd_tb_env.svh"
  `include "dv/tb/fhd_tb_backdoor.svh"
  `include "dv/tb/fhd_tb_test.svh"
  `include "dv/tb/fhd_h3_ref.svh"
  `include "dv/tests/fhd_test_smoke.svh"
  `include "dv/tests/fhd_test_random.svh"
  `include "dv/tests/fhd_test_linerate.svh"
  `include "dv/tests/fhd_test_registers.svh"
  `include "dv/tests/fhd_test_acl_fill.svh"
  `include "dv/tests/fhd_directed.svh"
  `include "dv/tests/fhd_route_tests.svh"
  `include "dv/tests/fhd_cuckoo_tests.svh"
  `include "dv/tests/fhd_capacity.svh"
  `include "dv/tests/fhd_soak_tests.svh"
  `include "dv/tb/fhd_tb_select.svh"
endpackage

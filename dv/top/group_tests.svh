`include "random_tests.svh"
`include "degree_tests.svh"
`include "corner_tests.svh"
`include "perf_tests.svh"

// these tests read state inside the engine, which a gate-level netlist does not keep
`ifndef RF_GATE_LEVEL
`include "abort_tests.svh"
`include "wipe_tests.svh"
`include "wiperule_tests.svh"
`include "degree_rules_tests.svh"
`include "zeroize_tests.svh"
`endif

task automatic run_group_test(output bit found);
  found = 1'b1;
  if (random_test_known(test_name)) run_random_test();
  else if (degree_test_known(test_name)) run_degree_test();
  else if (corner_test_known(test_name)) run_corner_test();
  else if (perf_test_known(test_name)) run_perf_test();
`ifndef RF_GATE_LEVEL
  else if (abort_test_known(test_name)) run_abort_test();
  else if (wipe_test_known(test_name)) run_wipe_test();
  else if (wiperule_test_known(test_name)) run_wiperule_test();
  else if (degree_rules_test_known(test_name)) run_degree_rules_test();
  else if (zeroize_test_known(test_name)) run_zeroize_test();
`endif
  else found = 1'b0;
endtask

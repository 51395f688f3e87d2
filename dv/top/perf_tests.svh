function automatic bit perf_test_known(string name);
  return 1'b0;
endfunction

task automatic run_perf_test();
endtask

function automatic bit corner_test_known(string name);
  return 1'b0;
endfunction

task automatic run_corner_test();
endtask

function automatic bit random_test_known(string name);
  return 1'b0;
endfunction

task automatic run_random_test();
endtask

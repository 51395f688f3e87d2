function automatic bit abort_test_known(string name);
  return 1'b0;
endfunction

task automatic run_abort_test();
endtask

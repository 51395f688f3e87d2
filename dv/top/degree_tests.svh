function automatic bit degree_test_known(string name);
  return 1'b0;
endfunction

task automatic run_degree_test();
endtask

function automatic bit degree_test_known(string name);
  return (name.len() > 7 && name.substr(0, 6) == "degree_") || name == "build_sign_det";
endfunction

task automatic test_degree();
  int load;
  load = int'(param("serial"));
  watchdog_limit = cycle + 3_000_000;
  run_serial(0, load);
  run_group(load, job_count);
  check_heads();
  if (trng_taken != TRNG_BLOCK) fail($sformatf("%0d TRNG words taken for one SIGN", trng_taken));
endtask

task automatic test_build_sign_det();
  $display("build_sign_det: build %h, %0d key slots", BUILD_VALUE, KEY_SLOTS);
  for (int layout = 0; layout < 2; layout++) begin
    int sign_first;
    int sign_end;
    sign_first = int'(param($sformatf("sign_%0d", layout)));
    sign_end = layout == 0 ? int'(param("load_1")) : int'(param("end"));
    run_serial(int'(param($sformatf("load_%0d", layout))), sign_first);
    run_group(sign_first, sign_end);
    check_heads();
  end
endtask

task automatic run_degree_test();
  if (test_name == "build_sign_det") fork test_build_sign_det(); join
  else fork test_degree(); join
endtask

  // Cal tests

  task automatic run_cal_test(string name, output bit found);
    found = 0;
  endtask

  // Analysis tests

  task automatic run_analysis_test(string name, output bit found);
    found = 0;
  endtask

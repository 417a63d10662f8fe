  // Wander tests

  task automatic run_wander_test(string name, output bit found);
    found = 0;
  endtask

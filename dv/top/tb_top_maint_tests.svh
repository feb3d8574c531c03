// Maintenance and reclaim tests

// Test dispatch; found is set if the name is one of these tests
task automatic run_maint_test(string name, output bit found);
  found = 1'b0;
endtask

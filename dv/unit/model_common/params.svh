// Parameters, checks and watchdog of the model testbenches

  string data_dir;
  int params[string];
  bit params_ready = 1'b0;
  int errors = 0;
  int checks = 0;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  task automatic read_params();
    int handle;
    string key;
    int value;
    handle = $fopen({data_dir, "/params.txt"}, "r");
    if (handle == 0) $fatal(1, "cannot open params.txt in %s", data_dir);
    while ($fscanf(handle, "%s %d\n", key, value) == 2) params[key] = value;
    $fclose(handle);
  endtask

  // Report the verdict and stop
  task automatic finish_test();
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  endtask

  // Stop a run that hangs
  initial begin
    int limit;
    // Wait on a flag, because Verilator writes a string key in a wait condition into unquoted C++.
    wait (params_ready);
    limit = params["cycles"] + 1000;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles passed", limit);
  end

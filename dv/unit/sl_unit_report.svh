// Error counts, cycle watchdog and closing line of a unit bench, included in its module body

int checks = 0;
int errors = 0;

task automatic fail(input string what);
  errors++;
  if (errors <= 20) $display("%0t ERROR: %s", $time, what);
endtask

task automatic check(input bit ok, input string what);
  checks++;
  if (!ok) fail(what);
endtask

// The line that dv/run_tests.sh reads: a pass needs at least one check and no error
task automatic finish_test();
  if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
  else begin
    $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $error("%m: test failed");
  end
  $finish;
endtask

// Fails the run after the given number of clock cycles
task automatic watchdog(input int cycles);
  repeat (cycles) @(posedge clk);
  $display("TEST FAILED errors=%0d checks=%0d (watchdog)", errors + 1, checks);
  $error("%m: watchdog expired");
  $finish;
endtask

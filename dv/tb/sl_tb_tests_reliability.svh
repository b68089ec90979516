// Reliability tests: error log, counters, retry, poison and scrubbing

task automatic run_reliability_test(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask

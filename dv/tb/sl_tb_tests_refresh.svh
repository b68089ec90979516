// Refresh and self-refresh tests

task automatic run_refresh_test(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask

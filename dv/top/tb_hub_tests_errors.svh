// Error sources, link errors and resets in mid-traffic

task automatic run_errors_test(input string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask

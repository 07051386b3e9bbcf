// Drop reasons, gate swaps, shaper limits, preemption and recovery windows

task automatic run_paths_test(input string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask

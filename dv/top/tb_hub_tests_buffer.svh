// Buffer faults and clean-up

task automatic run_buffer_test(input string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask

// Endpoint link preemption, holds and stamps

task automatic run_link_test(input string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask

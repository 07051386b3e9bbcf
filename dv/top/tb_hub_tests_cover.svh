// Cover points and port events

task automatic run_cover_test(input string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask

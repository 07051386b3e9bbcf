// Hub top-level tests of drains, holds under replay and window starts, included into tb_hub

task automatic run_timing_test(input string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask

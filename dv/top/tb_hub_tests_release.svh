// Hub top-level tests of credit floors and link-domain resets, included into tb_hub

task automatic run_release_test(input string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask

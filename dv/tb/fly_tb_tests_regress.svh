// random regression over the modes, data-bus stream

task automatic run_test_regress(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask

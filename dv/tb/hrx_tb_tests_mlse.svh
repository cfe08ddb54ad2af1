// Top-level tests of the mlse area, selected by +TEST=

task automatic run_mlse_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask

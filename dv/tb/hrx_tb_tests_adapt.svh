// Top-level tests of the adapt area, selected by +TEST=

task automatic run_adapt_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask

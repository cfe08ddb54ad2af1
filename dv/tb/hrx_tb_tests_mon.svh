// Top-level tests of the mon area, selected by +TEST=

task automatic run_mon_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask

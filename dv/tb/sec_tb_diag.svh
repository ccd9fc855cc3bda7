// Diagnostics snapshot tests, included in sec_tb

task automatic run_diag_test(string name, output bit found);
  found = 1'b1;
  case (1'b1)
    default: found = 1'b0;
  endcase
endtask

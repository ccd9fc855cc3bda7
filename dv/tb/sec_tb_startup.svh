// Start-up acceptance tests, included in sec_tb

task automatic run_startup_test(string name, output bit found);
  found = 1'b1;
  case (1'b1)
    default: found = 1'b0;
  endcase
endtask

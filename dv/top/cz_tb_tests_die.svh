// Included in cz_tb_tests: harvested dies, fault chains and error summaries

task run_die(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask

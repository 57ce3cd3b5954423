// Home slice testbench at 4 sets, so that sets fill and ways run out.
module tb_home_small;
  tb_home_env #(.DIR_SETS(4)) u_env ();
endmodule

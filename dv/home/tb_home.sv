// Home slice testbench at 64 sets.
module tb_home;
  tb_home_env #(.DIR_SETS(64)) u_env ();
endmodule

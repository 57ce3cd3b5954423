// Home slice testbench at the default 512 sets.
module tb_home_full;
  tb_home_env #(.DIR_SETS(512)) u_env ();
endmodule

// Proxy home testbench at 4 sets, for directory victims.
module tb_sock_home_small;
  tb_sock_home_env #(.DIR_SETS(4)) u_env ();
endmodule

// Proxy home testbench at 64 sets.
module tb_sock_home;
  tb_sock_home_env #(.DIR_SETS(64)) u_env ();
endmodule

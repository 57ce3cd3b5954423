// Proxy home testbench at the shipped 512 sets, for the close's walk.
module tb_sock_home_big;
  tb_sock_home_env #(.DIR_SETS(512)) u_env ();
endmodule

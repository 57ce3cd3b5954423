// Link layer testbench at the smallest LINK_DELAY, 1.
module tb_sock_link_d1;
  tb_sock_link_env #(.LINK_DELAY(1)) u_env ();
endmodule

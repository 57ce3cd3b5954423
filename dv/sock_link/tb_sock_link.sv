// Link layer testbench at the default LINK_DELAY of 8.
module tb_sock_link;
  tb_sock_link_env #(.LINK_DELAY(8)) u_env ();
endmodule

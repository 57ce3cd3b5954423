// Link layer testbench at LINK_DELAY 3.
module tb_sock_link_d3;
  tb_sock_link_env #(.LINK_DELAY(3)) u_env ();
endmodule

// Two-socket testbench at K = 3
module tb_sock_k3;
  tb_sock #(.K(3)) u_tb ();
endmodule

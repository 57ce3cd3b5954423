// Two-socket testbench at K = 2
module tb_sock_k2;
  tb_sock #(.K(2)) u_tb ();
endmodule

// Two-socket testbench at K = 8
module tb_sock_k8;
  tb_sock #(.K(8)) u_tb ();
endmodule

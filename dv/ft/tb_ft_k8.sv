// Fault-routing testbench at K = 8.
module tb_ft_k8;

  tb_ft #(.K(8)) u_tb ();

endmodule

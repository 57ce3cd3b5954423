// Fault-routing testbench at K = 7.
module tb_ft_k7;

  tb_ft #(.K(7)) u_tb ();

endmodule

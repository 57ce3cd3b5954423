// Top-level testbench at K = 3
module tb_top_k3;
  tb_top #(.K(3)) u_tb ();
endmodule

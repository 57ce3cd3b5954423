// Top-level testbench at K = 8
module tb_top_k8;
  tb_top #(.K(8)) u_tb ();
endmodule

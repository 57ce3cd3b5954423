// Top-level testbench at K = 7
module tb_top_k7;
  tb_top #(.K(7)) u_tb ();
endmodule

// Tops of the register block testbench, one per mesh size
module tb_csr_k8;
  tb_csr #(.K(8)) u_tb ();
endmodule

module tb_csr_k7;
  tb_csr #(.K(7)) u_tb ();
endmodule

module tb_csr_k2;
  tb_csr #(.K(2)) u_tb ();
endmodule

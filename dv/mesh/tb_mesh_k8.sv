// Mesh testbench at K = 8.
module tb_mesh_k8;

  tb_mesh #(.K(8)) u_tb ();

endmodule

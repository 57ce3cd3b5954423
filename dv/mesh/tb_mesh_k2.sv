// Mesh testbench at K = 2.
module tb_mesh_k2;

  tb_mesh #(.K(2)) u_tb ();

endmodule

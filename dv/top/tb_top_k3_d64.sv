// Top-level testbench at K = 3 with 64 directory sets per slice
module tb_top_k3_d64;
  tb_top #(
      .K       (3),
      .DIR_SETS(64)
  ) u_tb ();
endmodule

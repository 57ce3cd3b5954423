// Top-level testbench at K = 2 with 64 directory sets per slice
module tb_top_k2_d64;
  tb_top #(
      .K       (2),
      .DIR_SETS(64)
  ) u_tb ();
endmodule

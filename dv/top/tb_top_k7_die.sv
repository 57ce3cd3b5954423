// Top-level testbench at K = 7 with dead-router junk and the hop monitor
module tb_top_k7_die;
  tb_top #(
      .K          (7),
      .DIE_MONITOR(1'b1)
  ) u_tb ();
endmodule

// Top-level testbench at K = 8 with dead-router junk and the hop monitor
module tb_top_k8_die;
  tb_top #(
      .K          (8),
      .DIE_MONITOR(1'b1)
  ) u_tb ();
endmodule

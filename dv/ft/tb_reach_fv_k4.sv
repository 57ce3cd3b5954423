// Proof harness in simulation at K = 4.
module tb_reach_fv_k4;

  tb_reach_fv #(.K(4)) u_tb ();

endmodule

// Router testbench top for the response network router.
module tb_rtr_rsp;
  tb_rtr_env #(.NUM_VC(cz_pkg::RSP_VCS)) u_env ();
endmodule

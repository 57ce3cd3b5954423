// Router testbench top for the request network router.
module tb_rtr_req;
  tb_rtr_env #(.NUM_VC(cz_pkg::REQ_VCS)) u_env ();
endmodule

// One L2 port of the fabric as the testbench sees it
interface cz_tb_l2_if (
    input logic clk,
    input logic rst_n
);
  import cz_pkg::*;

  logic         req_valid;
  logic         req_ready;
  cz_l2_req_t   req;
  logic         fill_valid;
  logic         fill_ready;
  cz_l2_fill_t  fill;
  logic         probe_valid;
  logic         probe_ready;
  cz_l2_probe_t probe;
  logic         presp_valid;
  logic         presp_ready;
  cz_l2_presp_t presp;

  // Fabric side: held valid and payload
  a_fill_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && fill_valid && !fill_ready |=> fill_valid && $stable(
      fill
  ));
  a_probe_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && probe_valid && !probe_ready |=> probe_valid && $stable(
      probe
  ));

  // Testbench side, checked as well to keep the models honest
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && req_valid && !req_ready |=> req_valid && $stable(
      req
  ));
  a_presp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && presp_valid && !presp_ready |=> presp_valid && $stable(
      presp
  ));

  // Nothing is accepted or presented under reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !req_ready && !presp_ready && !fill_valid && !probe_valid);

  // No unknown control values out of reset
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_ready, fill_valid, probe_valid, presp_ready}
  ));
endinterface

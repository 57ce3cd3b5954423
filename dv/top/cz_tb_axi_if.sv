// One AXI4 port; DUT_MASTER tells which side the fabric drives
interface cz_tb_axi_if #(
    parameter bit DUT_MASTER = 1'b1
) (
    input logic clk,
    input logic rst_n
);
  import cz_pkg::*;

  logic       aw_valid;
  logic       aw_ready;
  cz_axi_ax_t aw;
  logic       w_valid;
  logic       w_ready;
  cz_axi_w_t  w;
  logic       b_valid;
  logic       b_ready;
  cz_axi_b_t  b;
  logic       ar_valid;
  logic       ar_ready;
  cz_axi_ax_t ar;
  logic       r_valid;
  logic       r_ready;
  cz_axi_r_t  r;

  // Handshake rules of both sides
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && aw_valid && !aw_ready |=> aw_valid && $stable(
      aw
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && w_valid && !w_ready |=> w_valid && $stable(
      w
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && b_valid && !b_ready |=> b_valid && $stable(
      b
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && r_valid && !r_ready |=> r_valid && $stable(
      r
  ));

  // Under reset every valid is low, and the fabric asserts no ready
  a_reset_valid :
  assert property (@(posedge clk) !rst_n |-> !aw_valid && !w_valid && !b_valid && !ar_valid && !r_valid);
  if (DUT_MASTER) begin : g_master
    a_reset_ready :
    assert property (@(posedge clk) !rst_n |-> !b_ready && !r_ready);
    a_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {aw_valid, w_valid, ar_valid, b_ready, r_ready}
    ));
  end else begin : g_slave
    a_reset_ready :
    assert property (@(posedge clk) !rst_n |-> !aw_ready && !w_ready && !ar_ready);
    a_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {aw_ready, w_ready, ar_ready, b_valid, r_valid}
    ));
  end
endinterface

// Proof top of the recovery rule. Every input of the end is free, and each
// check is asserted on its own, so a failure names it.
module cz_sock_link_retry_top (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_socket,
    input logic [  5:0] i_sock_bit,
    input logic         i_enable,
    input logic         i_train_ok,
    input logic         i_agent_closed,
    input logic         i_home_closed,
    input logic         i_rx_valid,
    input logic         i_rx_credit,
    input logic         i_rx_ctrl,
    input logic [127:0] i_rx_ctrl_hdr,
    input logic         i_rx_rule_err,
    input logic         i_tx_other
);

  logic [6:0] ok;
  // The proof needs one known register to mark its first cycle
  logic       first_r = 1'b1;

  cz_sock_link_retry_fv u_fv (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_socket      (i_socket),
      .i_sock_bit    (i_sock_bit),
      .i_enable      (i_enable),
      .i_train_ok    (i_train_ok),
      .i_agent_closed(i_agent_closed),
      .i_home_closed (i_home_closed),
      .i_rx_valid    (i_rx_valid),
      .i_rx_credit   (i_rx_credit),
      .i_rx_ctrl     (i_rx_ctrl),
      .i_rx_ctrl_hdr (i_rx_ctrl_hdr),
      .i_rx_rule_err (i_rx_rule_err),
      .i_tx_other    (i_tx_other),
      .o_ok          (ok)
  );

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // Immediate assertions, so that each step of an induction checks its own
  // state rather than the one before it
  always_comb begin
    if (!first_r && i_rst_n) begin
      a_down_when : assert (ok[0]);
      a_down_repeated : assert (ok[1]);
      a_run_max : assert (ok[2]);
      a_down_ends_training : assert (ok[3]);
      a_waiting_quiet : assert (ok[4]);
      a_far_left : assert (ok[5]);
      a_run_counted : assert (ok[6]);
    end
  end

endmodule

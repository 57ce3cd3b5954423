// Link layer of the multi-socket bridge. It owns the chip-to-chip port pair:
// one transmit register and one credit register drive the PHY, and one
// receive register takes its flits. Between them sit the transmit choice with
// the send credits, the receive checks with the RSP buffer and the owed
// credits, and the link state machine.
module cz_sock_link
  import cz_pkg::*;
  import cz_sock_pkg::*;
#(
    parameter int unsigned LINK_DELAY = 8
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_socket,
    input  logic           [5:0] i_sock_bit,
    input  logic                 i_enable,
    input  logic                 i_train_ok,
    output logic                 o_sock_tx_valid,
    output cz_sock_class_e       o_sock_tx_class,
    output cz_flit_t             o_sock_tx_flit,
    input  logic           [2:0] i_sock_tx_credit,
    input  logic                 i_sock_rx_valid,
    input  cz_sock_class_e       i_sock_rx_class,
    input  cz_flit_t             i_sock_rx_flit,
    output logic           [2:0] o_sock_rx_credit,
    input  logic                 i_req_valid,
    output logic                 o_req_ready,
    input  cz_flit_t             i_req_flit,
    input  logic                 i_snp_valid,
    output logic                 o_snp_ready,
    input  cz_flit_t             i_snp_flit,
    input  logic                 i_rsph_valid,
    output logic                 o_rsph_ready,
    input  cz_flit_t             i_rsph_flit,
    input  logic                 i_rspa_valid,
    output logic                 o_rspa_ready,
    input  cz_flit_t             i_rspa_flit,
    input  logic                 i_line_credit,
    output logic                 o_req_rx_valid,
    output cz_flit_t             o_req_rx_flit,
    output logic                 o_snp_rx_valid,
    output cz_flit_t             o_snp_rx_flit,
    output logic                 o_rsph_rx_valid,
    input  logic                 i_rsph_rx_ready,
    output cz_flit_t             o_rsph_rx_flit,
    output logic                 o_rspa_rx_valid,
    input  logic                 i_rspa_rx_ready,
    output cz_flit_t             o_rspa_rx_flit,
    input  logic                 i_req_credit_ret,
    input  logic                 i_snp_credit_ret,
    output cz_link_state_e       o_state,
    input  logic                 i_agent_closed,
    input  logic                 i_home_closed,
    output logic                 o_mismatch,
    output logic           [7:0] o_req_credits,
    output logic           [7:0] o_snp_credits,
    output logic           [7:0] o_rsp_credits,
    output logic                 o_downs_inc,
    output logic                 o_link_err_inc,
    output logic                 o_err_valid,
    output cz_err_rec_t          o_err
);

  logic          up;
  logic          ctrl_valid;
  cz_flit_t      ctrl_flit;
  logic          tx_sent;
  logic          rx_valid;
  logic          rx_credit;
  logic          rx_ctrl;
  cz_sock_ctrl_t rx_ctrl_hdr;
  logic          rule_err;

  cz_sock_link_ctrl u_ctrl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_socket      (i_socket),
      .i_sock_bit    (i_sock_bit),
      .i_enable      (i_enable),
      .i_train_ok    (i_train_ok),
      .i_agent_closed(i_agent_closed),
      .i_home_closed (i_home_closed),
      .i_rx_valid    (rx_valid),
      .i_rx_credit   (rx_credit),
      .i_rx_ctrl     (rx_ctrl),
      .i_rx_ctrl_hdr (rx_ctrl_hdr),
      .i_rx_rule_err (rule_err),
      .i_tx_sent     (tx_sent),
      .o_ctrl_valid  (ctrl_valid),
      .o_ctrl_flit   (ctrl_flit),
      .o_state       (o_state),
      .o_up          (up),
      .o_mismatch    (o_mismatch),
      .o_downs_inc   (o_downs_inc),
      .o_link_err_inc(o_link_err_inc),
      .o_err_valid   (o_err_valid),
      .o_err         (o_err)
  );

  cz_sock_link_tx #(
      .LINK_DELAY(LINK_DELAY)
  ) u_tx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_up            (up),
      .i_ctrl_valid    (ctrl_valid),
      .i_ctrl_flit     (ctrl_flit),
      .o_sent          (tx_sent),
      .i_req_valid     (i_req_valid),
      .o_req_ready     (o_req_ready),
      .i_req_flit      (i_req_flit),
      .i_snp_valid     (i_snp_valid),
      .o_snp_ready     (o_snp_ready),
      .i_snp_flit      (i_snp_flit),
      .i_rsph_valid    (i_rsph_valid),
      .o_rsph_ready    (o_rsph_ready),
      .i_rsph_flit     (i_rsph_flit),
      .i_rspa_valid    (i_rspa_valid),
      .o_rspa_ready    (o_rspa_ready),
      .i_rspa_flit     (i_rspa_flit),
      .i_line_credit   (i_line_credit),
      .i_sock_tx_credit(i_sock_tx_credit),
      .o_credit_in     (rx_credit),
      .o_sock_tx_valid (o_sock_tx_valid),
      .o_sock_tx_class (o_sock_tx_class),
      .o_sock_tx_flit  (o_sock_tx_flit),
      .o_req_credits   (o_req_credits),
      .o_snp_credits   (o_snp_credits),
      .o_rsp_credits   (o_rsp_credits)
  );

  cz_sock_link_rx #(
      .LINK_DELAY(LINK_DELAY)
  ) u_rx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_up            (up),
      .i_sock_rx_valid (i_sock_rx_valid),
      .i_sock_rx_class (i_sock_rx_class),
      .i_sock_rx_flit  (i_sock_rx_flit),
      .o_sock_rx_credit(o_sock_rx_credit),
      .o_rx_valid      (rx_valid),
      .o_rx_ctrl       (rx_ctrl),
      .o_rx_ctrl_hdr   (rx_ctrl_hdr),
      .o_rule_err      (rule_err),
      .o_req_rx_valid  (o_req_rx_valid),
      .o_req_rx_flit   (o_req_rx_flit),
      .o_snp_rx_valid  (o_snp_rx_valid),
      .o_snp_rx_flit   (o_snp_rx_flit),
      .o_rsph_rx_valid (o_rsph_rx_valid),
      .i_rsph_rx_ready (i_rsph_rx_ready),
      .o_rsph_rx_flit  (o_rsph_rx_flit),
      .o_rspa_rx_valid (o_rspa_rx_valid),
      .i_rspa_rx_ready (i_rspa_rx_ready),
      .o_rspa_rx_flit  (o_rspa_rx_flit),
      .i_req_credit_ret(i_req_credit_ret),
      .i_snp_credit_ret(i_snp_credit_ret)
  );

  // Assertions
  a_no_send_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_sock_tx_valid && o_sock_rx_credit == '0);
  a_push_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_rx_valid || o_snp_rx_valid || o_rsph_rx_valid || o_rspa_rx_valid |-> up);
  a_one_rsp_part :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rsph_rx_valid && o_rspa_rx_valid));
  a_credits_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !up |=> (o_sock_rx_credit == '0 || $past(up))
      && (!o_sock_tx_valid || o_sock_tx_class == SCLASS_CTRL || $past(up)));
  a_param :
  assert property (@(posedge i_clk) LINK_DELAY >= 1);

endmodule

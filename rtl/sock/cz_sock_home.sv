// Proxy home of the multi-socket bridge: a home and directory in proxy mode
// on the network interface of node K-1 and on the link. It is the home of
// every remote line used in this socket.
module cz_sock_home
  import cz_pkg::*;
  import cz_home_pkg::*;
  import cz_sock_pkg::*;
#(
    parameter int unsigned K = 8,
    parameter int unsigned DIR_SETS_P = 512
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  cz_node_t    i_node,
    input  node_mask_t  i_live,
    input  logic        i_link_up,
    input  logic        i_closing,
    output logic        o_closed,
    output logic        o_settled,
    output logic        o_sweep_done,
    // Link
    output logic        o_req_valid,
    input  logic        i_req_ready,
    output cz_flit_t    o_req_flit,
    output logic        o_rsph_valid,
    input  logic        i_rsph_ready,
    output cz_flit_t    o_rsph_flit,
    output logic        o_line_credit,
    input  logic        i_snp_rx_valid,
    input  cz_flit_t    i_snp_rx_flit,
    output logic        o_snp_credit_ret,
    input  logic        i_rsph_rx_valid,
    output logic        o_rsph_rx_ready,
    input  cz_flit_t    i_rsph_rx_flit,
    // Network interface of node K-1
    input  logic        i_q_valid,
    output logic        o_q_ready,
    input  cz_flit_t    i_q_flit,
    output logic        o_f_valid,
    input  logic        i_f_ready,
    output cz_flit_t    o_f_flit,
    output logic        o_r_valid,
    input  logic        i_r_ready,
    output cz_flit_t    o_r_flit,
    input  logic        i_rin_valid,
    output logic        o_rin_ready,
    input  cz_flit_t    i_rin_flit,
    // Errors
    output logic        o_err_valid,
    output cz_err_rec_t o_err,
    output logic        o_sbe,
    output logic        o_err_compl_inc,
    output logic        o_lost_inc
);

  link_in_t  link_in;
  link_out_t link_out;

  always_comb begin
    link_in = '0;
    link_in.up = i_link_up;
    link_in.closing = i_closing;
    link_in.req_ready = i_req_ready;
    link_in.rsp_ready = i_rsph_ready;
    link_in.rsp_rx_valid = i_rsph_rx_valid;
    link_in.rsp_rx_flit = i_rsph_rx_flit;
    link_in.snp_valid = i_snp_rx_valid;
    link_in.snp_flit = i_snp_rx_flit;
  end

  cz_home #(
      .K       (K),
      .DIR_SETS(DIR_SETS_P),
      .PROXY   (1'b1)
  ) u_home (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_node       (i_node),
      .i_live       (i_live),
      // The proxy home is home to remote lines, so it keeps no
      // remote-socket bit of its own
      .i_two_sockets(1'b0),
      .i_sock_bit   (6'(cz_sock_pkg::SOCK_BIT_RESET)),
      .i_socket     (1'b0),
      .i_rxq_valid  (i_q_valid),
      .o_rxq_ready  (o_q_ready),
      .i_rxq_flit   (i_q_flit),
      .i_rxr_valid  (i_rin_valid),
      .o_rxr_ready  (o_rin_ready),
      .i_rxr_flit   (i_rin_flit),
      .o_txf_valid  (o_f_valid),
      .i_txf_ready  (i_f_ready),
      .o_txf_flit   (o_f_flit),
      .o_txr_valid  (o_r_valid),
      .i_txr_ready  (i_r_ready),
      .o_txr_flit   (o_r_flit),
      .o_err_valid  (o_err_valid),
      .o_err        (o_err),
      .o_sbe        (o_sbe),
      .i_link       (link_in),
      .o_link       (link_out)
  );

  assign o_req_valid = link_out.req_valid;
  assign o_req_flit = link_out.req_flit;
  assign o_rsph_valid = link_out.rsp_valid;
  assign o_rsph_flit = link_out.rsp_flit;
  assign o_rsph_rx_ready = link_out.rsp_rx_ready;
  assign o_line_credit = link_out.line_credit;
  assign o_lost_inc = link_out.lost_inc;
  assign o_err_compl_inc = link_out.err_compl_inc;

  // Init sweep: both banks are cleared at once, one row of each a cycle,
  // and the directory takes requests from the cycle after
  localparam int unsigned SWEEP_CYCLES = DIR_SETS_P / 2;
  localparam int unsigned SWEEP_W = $clog2(SWEEP_CYCLES + 1);

  logic [SWEEP_W-1:0] sweep_count_r;
  logic               sweep_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_count_r <= '0;
      sweep_done_r  <= 1'b0;
    end else if (!sweep_done_r) begin
      sweep_count_r <= sweep_count_r + 1'b1;
      sweep_done_r  <= sweep_count_r == SWEEP_W'(SWEEP_CYCLES);
    end
  end

  assign o_sweep_done = sweep_done_r;

  assign o_snp_credit_ret = link_out.snp_credit_ret;
  assign o_closed = link_out.closed;
  assign o_settled = link_out.settled;

  // Ports
  a_snoop_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snp_rx_valid |-> i_snp_rx_flit.head && i_snp_rx_flit.tail);

endmodule

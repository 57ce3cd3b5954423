// Multi-socket bridge at node K-1. The link layer owns the port pair to the
// other socket, the proxy agent stands for that socket at our homes, and the
// proxy home is the home of every remote line here. We join the three, keep
// the LINK_ERR counters and build the LINK_STATUS word for the readback bus.
module cz_sock
  import cz_pkg::*;
  import cz_sock_pkg::*;
#(
    parameter int unsigned LINK_DELAY = LINK_DELAY_DEFAULT,
    parameter int unsigned DIR_SETS_P = cz_pkg::DIR_SETS
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input cz_node_t i_node,

    // Link port
    input  logic                 i_socket,
    output logic                 o_sock_tx_valid,
    output cz_sock_class_e       o_sock_tx_class,
    output cz_flit_t             o_sock_tx_flit,
    input  logic           [2:0] i_sock_tx_credit,
    input  logic                 i_sock_rx_valid,
    input  cz_sock_class_e       i_sock_rx_class,
    input  cz_flit_t             i_sock_rx_flit,
    output logic           [2:0] o_sock_rx_credit,

    // Committed configuration and controls
    input logic                      i_two_sockets,
    input logic [   NODE_W-1:0]      i_sock_bit,
    input logic                      i_cfg_err,
    input logic                      i_link_enable,
    input logic                      i_link_err_clear,
    input logic [MAX_NODES-1:0]      i_live,
    input logic [MAX_NODES-1:0][5:0] i_remap,

    // Proxy agent streams at the network interface
    output logic     o_agent_q_valid,
    input  logic     i_agent_q_ready,
    output cz_flit_t o_agent_q_flit,
    output logic     o_agent_r_valid,
    input  logic     i_agent_r_ready,
    output cz_flit_t o_agent_r_flit,
    input  logic     i_agent_f_valid,
    output logic     o_agent_f_ready,
    input  cz_flit_t i_agent_f_flit,
    input  logic     i_agent_rin_valid,
    output logic     o_agent_rin_ready,
    input  cz_flit_t i_agent_rin_flit,

    // Proxy home streams at the network interface
    input  logic     i_home_q_valid,
    output logic     o_home_q_ready,
    input  cz_flit_t i_home_q_flit,
    output logic     o_home_f_valid,
    input  logic     i_home_f_ready,
    output cz_flit_t o_home_f_flit,
    output logic     o_home_r_valid,
    input  logic     i_home_r_ready,
    output cz_flit_t o_home_r_flit,
    input  logic     i_home_rin_valid,
    output logic     o_home_rin_ready,
    input  cz_flit_t i_home_rin_flit,

    // Readback words
    output logic [31:0] o_link_status,
    output logic [31:0] o_link_err,

    // Error sources 8 to 10 of the tile, and corrected proxy directory errors
    output logic        [SOCK_ERR_SOURCES-1:0] o_err_valid,
    output cz_err_rec_t [SOCK_ERR_SOURCES-1:0] o_err,
    output logic                               o_sbe
);

  localparam int unsigned COUNT_W = 8;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // LINK_ERR counters, in the order of their fields
  localparam int unsigned COUNTERS = 4;
  localparam int unsigned CNT_DOWNS = 0;
  localparam int unsigned CNT_LINK_ERRS = 1;
  localparam int unsigned CNT_ERR_COMPL = 2;
  localparam int unsigned CNT_LOST = 3;

  // Ready streams between the parts, for the handshake checks
  localparam int unsigned INNER_STREAMS = 6;

  // Link state
  cz_link_state_e link_state;
  logic link_up;
  logic link_closing;
  logic status_up;
  logic train_ok;
  logic agent_closed;
  logic home_closed;
  logic home_settled;
  logic sweep_done;
  logic mismatch;
  logic [7:0] req_credits;
  logic [7:0] snp_credits;
  logic [7:0] rsp_credits;

  // Link transmit streams
  logic req_valid;
  logic req_ready;
  cz_flit_t req_flit;
  logic snp_valid;
  logic snp_ready;
  cz_flit_t snp_flit;
  logic rsph_valid;
  logic rsph_ready;
  cz_flit_t rsph_flit;
  logic rspa_valid;
  logic rspa_ready;
  cz_flit_t rspa_flit;
  logic line_credit;

  // Link receive streams
  logic req_rx_valid;
  cz_flit_t req_rx_flit;
  logic snp_rx_valid;
  cz_flit_t snp_rx_flit;
  logic rsph_rx_valid;
  logic rsph_rx_ready;
  cz_flit_t rsph_rx_flit;
  logic rspa_rx_valid;
  logic rspa_rx_ready;
  cz_flit_t rspa_rx_flit;
  logic req_credit_ret;
  logic snp_credit_ret;

  // Counter events
  logic [COUNTERS-1:0] count_inc;
  logic [COUNTERS-1:0][COUNT_W-1:0] count_r;

  assign link_up = link_state == LINK_UP;
  assign link_closing = link_state == LINK_CLOSING;
  assign train_ok = i_two_sockets && !i_cfg_err && sweep_done;

  cz_sock_link #(
      .LINK_DELAY(LINK_DELAY)
  ) u_link (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_socket        (i_socket),
      .i_sock_bit      (i_sock_bit),
      .i_enable        (i_link_enable),
      .i_train_ok      (train_ok),
      .o_sock_tx_valid (o_sock_tx_valid),
      .o_sock_tx_class (o_sock_tx_class),
      .o_sock_tx_flit  (o_sock_tx_flit),
      .i_sock_tx_credit(i_sock_tx_credit),
      .i_sock_rx_valid (i_sock_rx_valid),
      .i_sock_rx_class (i_sock_rx_class),
      .i_sock_rx_flit  (i_sock_rx_flit),
      .o_sock_rx_credit(o_sock_rx_credit),
      .i_req_valid     (req_valid),
      .o_req_ready     (req_ready),
      .i_req_flit      (req_flit),
      .i_snp_valid     (snp_valid),
      .o_snp_ready     (snp_ready),
      .i_snp_flit      (snp_flit),
      .i_rsph_valid    (rsph_valid),
      .o_rsph_ready    (rsph_ready),
      .i_rsph_flit     (rsph_flit),
      .i_rspa_valid    (rspa_valid),
      .o_rspa_ready    (rspa_ready),
      .i_rspa_flit     (rspa_flit),
      .i_line_credit   (line_credit),
      .o_req_rx_valid  (req_rx_valid),
      .o_req_rx_flit   (req_rx_flit),
      .o_snp_rx_valid  (snp_rx_valid),
      .o_snp_rx_flit   (snp_rx_flit),
      .o_rsph_rx_valid (rsph_rx_valid),
      .i_rsph_rx_ready (rsph_rx_ready),
      .o_rsph_rx_flit  (rsph_rx_flit),
      .o_rspa_rx_valid (rspa_rx_valid),
      .i_rspa_rx_ready (rspa_rx_ready),
      .o_rspa_rx_flit  (rspa_rx_flit),
      .i_req_credit_ret(req_credit_ret),
      .i_snp_credit_ret(snp_credit_ret),
      .o_state         (link_state),
      .i_agent_closed  (agent_closed),
      .i_home_closed   (home_closed),
      .o_mismatch      (mismatch),
      .o_req_credits   (req_credits),
      .o_snp_credits   (snp_credits),
      .o_rsp_credits   (rsp_credits),
      .o_downs_inc     (count_inc[CNT_DOWNS]),
      .o_link_err_inc  (count_inc[CNT_LINK_ERRS]),
      .o_err_valid     (o_err_valid[SOCK_ERR_LINK]),
      .o_err           (o_err[SOCK_ERR_LINK])
  );

  cz_sock_agent u_agent (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_node          (i_node),
      .i_remap         (i_remap),
      .i_link_up       (link_up),
      .i_closing       (link_closing),
      .o_closed        (agent_closed),
      .i_req_rx_valid  (req_rx_valid),
      .i_req_rx_flit   (req_rx_flit),
      .o_req_credit_ret(req_credit_ret),
      .o_rspa_valid    (rspa_valid),
      .i_rspa_ready    (rspa_ready),
      .o_rspa_flit     (rspa_flit),
      .o_snp_valid     (snp_valid),
      .i_snp_ready     (snp_ready),
      .o_snp_flit      (snp_flit),
      .i_rspa_rx_valid (rspa_rx_valid),
      .o_rspa_rx_ready (rspa_rx_ready),
      .i_rspa_rx_flit  (rspa_rx_flit),
      .o_q_valid       (o_agent_q_valid),
      .i_q_ready       (i_agent_q_ready),
      .o_q_flit        (o_agent_q_flit),
      .o_r_valid       (o_agent_r_valid),
      .i_r_ready       (i_agent_r_ready),
      .o_r_flit        (o_agent_r_flit),
      .i_f_valid       (i_agent_f_valid),
      .o_f_ready       (o_agent_f_ready),
      .i_f_flit        (i_agent_f_flit),
      .i_r_valid_in    (i_agent_rin_valid),
      .o_r_ready_in    (o_agent_rin_ready),
      .i_r_flit_in     (i_agent_rin_flit),
      .o_err_valid     (o_err_valid[SOCK_ERR_AGENT]),
      .o_err           (o_err[SOCK_ERR_AGENT])
  );

  cz_sock_home #(
      .DIR_SETS_P(DIR_SETS_P)
  ) u_home (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_node          (i_node),
      .i_live          (i_live),
      .i_link_up       (link_up),
      .i_closing       (link_closing),
      .o_closed        (home_closed),
      .o_settled       (home_settled),
      .o_sweep_done    (sweep_done),
      .o_req_valid     (req_valid),
      .i_req_ready     (req_ready),
      .o_req_flit      (req_flit),
      .o_rsph_valid    (rsph_valid),
      .i_rsph_ready    (rsph_ready),
      .o_rsph_flit     (rsph_flit),
      .o_line_credit   (line_credit),
      .i_snp_rx_valid  (snp_rx_valid),
      .i_snp_rx_flit   (snp_rx_flit),
      .o_snp_credit_ret(snp_credit_ret),
      .i_rsph_rx_valid (rsph_rx_valid),
      .o_rsph_rx_ready (rsph_rx_ready),
      .i_rsph_rx_flit  (rsph_rx_flit),
      .i_q_valid       (i_home_q_valid),
      .o_q_ready       (o_home_q_ready),
      .i_q_flit        (i_home_q_flit),
      .o_f_valid       (o_home_f_valid),
      .i_f_ready       (i_home_f_ready),
      .o_f_flit        (o_home_f_flit),
      .o_r_valid       (o_home_r_valid),
      .i_r_ready       (i_home_r_ready),
      .o_r_flit        (o_home_r_flit),
      .i_rin_valid     (i_home_rin_valid),
      .o_rin_ready     (o_home_rin_ready),
      .i_rin_flit      (i_home_rin_flit),
      .o_err_valid     (o_err_valid[SOCK_ERR_HOME]),
      .o_err           (o_err[SOCK_ERR_HOME]),
      .o_sbe           (o_sbe),
      .o_err_compl_inc (count_inc[CNT_ERR_COMPL]),
      .o_lost_inc      (count_inc[CNT_LOST])
  );

  // LINK_ERR counters
  // An event in the cycle of a clear is kept and counts after it, as the
  // error log does with an error that meets ERR_CLEAR.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      for (int unsigned c = 0; c < COUNTERS; c++) begin
        if (i_link_err_clear) begin
          count_r[c] <= COUNT_W'(count_inc[c]);
        end else if (count_inc[c] && count_r[c] != COUNT_MAX) begin
          count_r[c] <= count_r[c] + 1'b1;
        end
      end
    end
  end

  assign o_link_err = {
    count_r[CNT_LOST], count_r[CNT_ERR_COMPL], count_r[CNT_LINK_ERRS], count_r[CNT_DOWNS]
  };

  // LINK_STATUS, with the credit fields zero outside UP
  // An error completion of the link-down can still have a copy out when
  // the link comes up, so software sees UP only once the proxy home has
  // taken every such copy back. Until then the link is up inside the
  // bridge and STATE reads TRAINING.
  assign status_up = link_up && home_settled;

  always_comb begin
    o_link_status = '0;
    o_link_status[1:0] = link_up && !status_up ? LINK_TRAINING : link_state;
    o_link_status[2] = mismatch;
    if (status_up) begin
      o_link_status[15:8]  = req_credits;
      o_link_status[23:16] = snp_credits;
      o_link_status[31:24] = rsp_credits;
    end
  end

  // Assertions
  // Streams between the parts: valid held with the same flit until it moves
  logic [INNER_STREAMS-1:0] inner_valid;
  logic [INNER_STREAMS-1:0] inner_ready;
  cz_flit_t [INNER_STREAMS-1:0] inner_flit;

  assign inner_valid = {req_valid, snp_valid, rsph_valid, rspa_valid, rsph_rx_valid, rspa_rx_valid};
  assign inner_ready = {req_ready, snp_ready, rsph_ready, rspa_ready, rsph_rx_ready, rspa_rx_ready};
  assign inner_flit = {req_flit, snp_flit, rsph_flit, rspa_flit, rsph_rx_flit, rspa_rx_flit};

  // The proxy agent withdraws its SNP and RSP offers and the RSP buffer
  // empties when the link leaves UP, even in the middle of a packet, so
  // those four streams need to hold only while the link stays up
  localparam logic [INNER_STREAMS-1:0] CUT_AT_DOWN = 6'b010111;

  for (genvar s = 0; s < INNER_STREAMS; s++) begin : g_stream_checks
    a_valid_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && inner_valid[s] && !inner_ready[s] ##1 (link_up || !CUT_AT_DOWN[s])
        |-> inner_valid[s] && $stable(inner_flit[s]));
  end

  for (genvar c = 0; c < COUNTERS; c++) begin : g_count_checks
    a_count_saturates :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && !i_link_err_clear && count_r[c] == COUNT_MAX |=> count_r[c] == COUNT_MAX);
  end

  // The port's outputs come straight from registers, so they are low from
  // the first edge in reset on
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_sock_tx_valid && o_sock_rx_credit == '0);
  a_no_traffic_when_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      link_state == LINK_DOWN |-> !req_rx_valid && !snp_rx_valid);
  a_trains_when_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && link_state == LINK_TRAINING && $past(link_state) != LINK_TRAINING
      |-> $past(train_ok));
  a_link_err_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid[SOCK_ERR_LINK] |-> o_err[SOCK_ERR_LINK].code == ERR_LINK);
  a_agent_err_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid[SOCK_ERR_AGENT] |-> o_err[SOCK_ERR_AGENT].code == ERR_UNEXPECTED);
  a_home_err_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid[SOCK_ERR_HOME] |-> o_err[SOCK_ERR_HOME].code inside {
      ERR_UNEXPECTED, ERR_LINE_LOST, ERR_DIR_DBE});

endmodule

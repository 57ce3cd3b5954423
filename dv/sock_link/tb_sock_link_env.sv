// Two link ends joined by a PHY model, with the proxy agent and proxy home
// of each end modelled around them.
module tb_sock_link_env #(
    parameter int unsigned LINK_DELAY = 8
);
  import cz_pkg::*;
  import cz_sock_pkg::*;
  import tb_sock_link_pkg::*;

  localparam int unsigned RSP_FULL = 2 * LINK_DELAY + 5;
  localparam int unsigned RESET_CYCLES = 4;

  // Settings
  string test_name;
  int unsigned num_packets;
  int unsigned gap_pct;
  int unsigned hold_pct;
  int unsigned ready_pct;
  int unsigned req_hold_max;
  int unsigned snp_hold_max;
  int unsigned answer_max;
  int unsigned phy_extra;
  int unsigned num_resets;
  longint max_cycles;
  longint idle_limit;
  longint trace_until;
  bit enable_in_reset;

  logic clk;
  longint cycle;
  const string end_names[ENDS] = '{"A", "B"};
  string here[ENDS];

  // Ports of both ends, end 0 (A) is socket 0 and end 1 (B) socket 1
  logic rst_req[ENDS];
  logic rst_n[ENDS];
  logic socket[ENDS];
  logic [5:0] sock_bit[ENDS];
  logic enable[ENDS];
  logic train_ok[ENDS];
  logic out_valid[ENDS];
  cz_sock_class_e out_class[ENDS];
  cz_flit_t out_flit[ENDS];
  logic [2:0] out_credit[ENDS];
  logic in_valid[ENDS];
  cz_sock_class_e in_class[ENDS];
  cz_flit_t in_flit[ENDS];
  logic [2:0] in_credit[ENDS];
  logic st_valid[ENDS][STREAMS];
  logic st_ready[ENDS][STREAMS];
  cz_flit_t st_flit[ENDS][STREAMS];
  logic line_credit[ENDS];
  logic req_rx_valid[ENDS];
  cz_flit_t req_rx_flit[ENDS];
  logic snp_rx_valid[ENDS];
  cz_flit_t snp_rx_flit[ENDS];
  logic rsph_rx_valid[ENDS];
  logic rsph_rx_ready[ENDS];
  cz_flit_t rsph_rx_flit[ENDS];
  logic rspa_rx_valid[ENDS];
  logic rspa_rx_ready[ENDS];
  cz_flit_t rspa_rx_flit[ENDS];
  logic req_credit_ret[ENDS];
  logic snp_credit_ret[ENDS];
  cz_link_state_e state[ENDS];
  logic agent_closed[ENDS];
  logic home_closed[ENDS];
  logic mismatch[ENDS];
  logic [7:0] req_credits[ENDS];
  logic [7:0] snp_credits[ENDS];
  logic [7:0] rsp_credits[ENDS];
  logic downs_inc[ENDS];
  logic link_err_inc[ENDS];
  logic err_valid[ENDS];
  cz_err_rec_t err[ENDS];

  for (genvar e = 0; e < ENDS; e++) begin : g_end
    cz_sock_link #(
        .LINK_DELAY(LINK_DELAY)
    ) u_link (
        .i_clk           (clk),
        .i_rst_n         (rst_n[e]),
        .i_socket        (socket[e]),
        .i_sock_bit      (sock_bit[e]),
        .i_enable        (enable[e]),
        .i_train_ok      (train_ok[e]),
        .o_sock_tx_valid (out_valid[e]),
        .o_sock_tx_class (out_class[e]),
        .o_sock_tx_flit  (out_flit[e]),
        .i_sock_tx_credit(in_credit[e]),
        .i_sock_rx_valid (in_valid[e]),
        .i_sock_rx_class (in_class[e]),
        .i_sock_rx_flit  (in_flit[e]),
        .o_sock_rx_credit(out_credit[e]),
        .i_req_valid     (st_valid[e][STREAM_REQ]),
        .o_req_ready     (st_ready[e][STREAM_REQ]),
        .i_req_flit      (st_flit[e][STREAM_REQ]),
        .i_snp_valid     (st_valid[e][STREAM_SNP]),
        .o_snp_ready     (st_ready[e][STREAM_SNP]),
        .i_snp_flit      (st_flit[e][STREAM_SNP]),
        .i_rsph_valid    (st_valid[e][STREAM_RSPH]),
        .o_rsph_ready    (st_ready[e][STREAM_RSPH]),
        .i_rsph_flit     (st_flit[e][STREAM_RSPH]),
        .i_rspa_valid    (st_valid[e][STREAM_RSPA]),
        .o_rspa_ready    (st_ready[e][STREAM_RSPA]),
        .i_rspa_flit     (st_flit[e][STREAM_RSPA]),
        .i_line_credit   (line_credit[e]),
        .o_req_rx_valid  (req_rx_valid[e]),
        .o_req_rx_flit   (req_rx_flit[e]),
        .o_snp_rx_valid  (snp_rx_valid[e]),
        .o_snp_rx_flit   (snp_rx_flit[e]),
        .o_rsph_rx_valid (rsph_rx_valid[e]),
        .i_rsph_rx_ready (rsph_rx_ready[e]),
        .o_rsph_rx_flit  (rsph_rx_flit[e]),
        .o_rspa_rx_valid (rspa_rx_valid[e]),
        .i_rspa_rx_ready (rspa_rx_ready[e]),
        .o_rspa_rx_flit  (rspa_rx_flit[e]),
        .i_req_credit_ret(req_credit_ret[e]),
        .i_snp_credit_ret(snp_credit_ret[e]),
        .o_state         (state[e]),
        .i_agent_closed  (agent_closed[e]),
        .i_home_closed   (home_closed[e]),
        .o_mismatch      (mismatch[e]),
        .o_req_credits   (req_credits[e]),
        .o_snp_credits   (snp_credits[e]),
        .o_rsp_credits   (rsp_credits[e]),
        .o_downs_inc     (downs_inc[e]),
        .o_link_err_inc  (link_err_inc[e]),
        .o_err_valid     (err_valid[e]),
        .o_err           (err[e])
    );
  end

  // Model state
  link_scoreboard board;
  phy_channel phy[ENDS];
  int unsigned next_serial;

  // Transmit streams
  link_packet current[ENDS][STREAMS];
  int unsigned current_pos[ENDS][STREAMS];
  int unsigned gen_left[ENDS][STREAMS];
  bit gen_back_to_back[ENDS][STREAMS];
  link_packet answers[ENDS][$];
  longint answer_due[ENDS][$];
  bit hold_answers[ENDS];
  req_mode_e req_mode[ENDS];

  // Far consumers: request trackers, snoop trackers, RSP readiness
  longint req_trk_free[ENDS][$];
  longint snp_trk_free[ENDS][$];
  int unsigned req_owed[ENDS];
  int unsigned snp_owed[ENDS];
  int unsigned line_owed[ENDS];
  bit hold_req_trk[ENDS];
  bit hold_snp_trk[ENDS];
  int unsigned rsph_ready_pct[ENDS];
  int unsigned rspa_ready_pct[ENDS];
  int unsigned req_trk_peak[ENDS];
  int unsigned snp_trk_peak[ENDS];

  // Closing of the proxy agent and proxy home
  int unsigned agent_close_delay[ENDS];
  int unsigned home_close_delay[ENDS];
  longint closing_cycles[ENDS];
  longint closing_longest[ENDS];

  // A flit on the PHY in the first cycle after a reset
  bit first_cycle_flit[ENDS];

  // Wire monitor of what each end sends
  int tb_credits[ENDS][SOCK_CREDIT_CLASSES];
  int unsigned open_lines[ENDS];
  int unsigned open_lines_peak[ENDS];
  bit pkt_open[ENDS][SOCK_CREDIT_CLASSES];
  int unsigned pkt_left[ENDS][SOCK_CREDIT_CLASSES];
  int unsigned silent_run[ENDS];
  int unsigned inits_sent[ENDS];
  int unsigned idles_sent[ENDS];
  int unsigned downs_sent[ENDS];
  int unsigned retries_sent[ENDS];
  longint last_retry[ENDS];
  longint ack_sent_at[ENDS];
  longint ack_got_at[ENDS];
  longint spec_up_at[ENDS];
  longint up_lag_max[ENDS];
  longint last_training_exit[ENDS];
  longint last_close_flit[ENDS];
  longint last_session_exit[ENDS];
  longint own_round[ENDS];
  longint own_round_sent_at[ENDS];
  cz_sock_ctrl_t pending_init[ENDS];
  longint pending_init_at[ENDS];
  longint first_good_init[ENDS];
  int unsigned training_exits[ENDS];
  longint last_init_cycle[ENDS];
  longint first_init_cycle[ENDS];
  longint first_ack_cycle[ENDS];
  bit first_init_ack[ENDS];
  longint first_credit_out[ENDS];
  longint first_credit_in[ENDS];
  longint rsp_flits_sent[ENDS];
  int unsigned credit_out_not_up[ENDS];

  // State monitor
  cz_link_state_e state_prev[ENDS];
  longint up_run[ENDS];
  longint state_run[ENDS];
  longint reset_run[ENDS];
  longint training_since[ENDS];
  longint first_up_cycle[ENDS];
  longint last_up_exit[ENDS];
  int unsigned up_entries[ENDS];
  int unsigned up_exits[ENDS];
  longint last_rx_cycle[ENDS];
  longint last_rx_flit[ENDS];
  longint flit_gap_max[ENDS];
  bit session_up;
  bit closed_prev[ENDS];

  // Errors and counter pulses, seen and expected
  int unsigned err_reasons[ENDS][$];
  longint err_cycles[ENDS][$];
  int unsigned expect_reasons[ENDS][$];
  int unsigned downs_seen[ENDS];
  int unsigned link_errs_seen[ENDS];
  int unsigned expect_downs[ENDS];
  int unsigned expect_link_errs[ENDS];

  // Receive side holds
  logic rsph_held[ENDS];
  logic rspa_held[ENDS];
  cz_flit_t rsph_held_flit[ENDS];
  cz_flit_t rspa_held_flit[ENDS];
  longint last_progress;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  `include "tb_sock_link_model.svh"
  `include "tb_sock_link_tests.svh"

  // Models, in a fixed order each cycle
  always @(posedge clk) begin
    monitor_step();
    receive_step();
    tracker_step();
    transmit_step();
    phy_step();
    cycle++;
  end

  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $fatal(1, "TEST FAILED: cycle limit of %0d reached", max_cycles);
    end
    if (board != null && board.owed() > 0 && cycle - last_progress > idle_limit) begin
      $fatal(1, "TEST FAILED: no delivery for %0d cycles at cycle %0d, %0d packets owed",
             idle_limit, cycle, board.owed());
    end
  end

  initial begin
    get_settings();
    model_init();
    run_test();
  end

endmodule

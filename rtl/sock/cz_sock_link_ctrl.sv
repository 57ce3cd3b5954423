// Link state machine of one end. It trains with LinkInit, keeps an idle link
// alive with LinkIdle, takes the link down on a time-out or a far-end event
// and waits in CLOSING until both bridge parts have closed. In DOWN it waits
// for the far end to show that it left the last session, and repeats its
// LinkDown every 64 cycles until it does. The CTRL flit it asks for always
// leaves in the same cycle, ahead of every other class.
module cz_sock_link_ctrl
  import cz_pkg::*;
  import cz_sock_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_socket,
    input  logic           [5:0] i_sock_bit,
    input  logic                 i_enable,
    input  logic                 i_train_ok,
    input  logic                 i_agent_closed,
    input  logic                 i_home_closed,
    input  logic                 i_rx_valid,
    input  logic                 i_rx_credit,
    input  logic                 i_rx_ctrl,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cz_sock_ctrl_t        i_rx_ctrl_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 i_rx_rule_err,
    input  logic                 i_tx_sent,
    output logic                 o_ctrl_valid,
    output cz_flit_t             o_ctrl_flit,
    output cz_link_state_e       o_state,
    output logic                 o_up,
    output logic                 o_mismatch,
    output logic                 o_downs_inc,
    output logic                 o_link_err_inc,
    output logic                 o_err_valid,
    output cz_err_rec_t          o_err
);

  localparam int unsigned QUIET_W = 4;
  localparam int unsigned SILENT_W = 6;

  cz_link_state_e                    state_r;
  cz_link_state_e                    state_nxt;
  logic           [     QUIET_W-1:0] quiet_r;
  logic           [     QUIET_W-1:0] quiet_nxt;
  logic           [    SILENT_W-1:0] silent_r;
  logic           [    SILENT_W-1:0] silent_nxt;
  logic                              got_init_r;
  logic                              init_sent_r;
  logic           [LINK_ROUND_W-1:0] round_r;
  logic           [LINK_ROUND_W-1:0] far_round_r;
  logic           [LINK_ROUND_W-1:0] paired_r;
  logic                              mismatch_r;
  logic                              close_seen_r;
  logic                              far_down_r;
  logic                              far_down;
  logic                              far_event;

  // Received CTRL flits
  logic                              rx_init;
  logic                              rx_match;
  logic                              rx_late;
  logic                              rx_good;
  logic                              rx_bad;
  logic                              rx_down;
  logic                              first_good;
  logic                              new_far;
  logic                              rx_restart;
  logic                              rx_heard;
  logic                              timeout;

  // Decisions of this cycle
  logic                              training;
  logic                              up;
  logic                              go_up;
  logic                              leave_training;
  logic                              leave_up;
  logic                              waiting;
  logic                              retry;
  cz_link_err_e                      reason;
  logic                              log_down;
  logic                              log_mismatch;
  logic                              send_init;
  logic                              send_idle;
  logic                              send_down;
  cz_sock_ctrl_t                     ctrl_hdr;

  logic                              err_valid_r;
  cz_link_err_e                      err_reason_r;
  logic                              downs_inc_r;
  logic                              link_err_inc_r;

  assign training = state_r == LINK_TRAINING;
  assign up = state_r == LINK_UP;

  assign rx_init = i_rx_ctrl && i_rx_ctrl_hdr.kind == CTRL_INIT;
  assign rx_match = rx_init && i_rx_ctrl_hdr.socket != i_socket
      && i_rx_ctrl_hdr.sock_bit == i_sock_bit;
  assign rx_bad = rx_init && !rx_match;

  // A LinkInit before our first one of the training, or an ack that does
  // not echo our round, is ignored whole. It belongs to an earlier session,
  // possibly one from before a reset, whose round may be ours again.
  assign rx_late = !init_sent_r || i_rx_ctrl_hdr.ack && i_rx_ctrl_hdr.echo != round_r;
  assign rx_good = rx_match && !rx_late;
  assign rx_down = i_rx_ctrl && i_rx_ctrl_hdr.kind == CTRL_DOWN;
  assign first_good = training && rx_good && !got_init_r;
  assign new_far = first_good || training && rx_good && i_rx_ctrl_hdr.round != far_round_r;
  // A beat with credits alone also shows that the far end is alive
  assign rx_heard = i_rx_valid || i_rx_credit;
  assign timeout = !rx_heard && silent_r == '1;

  // Training
  // Every LinkInit carries the sender's training round, and an ack echoes
  // the round it answers. A good LinkInit of a round we have not answered
  // yet is answered with ack at once, so a LinkInit with ack set that echoes
  // our round always finds our own ack to its round sent, now or earlier.
  // An ack to an earlier round of ours is ignored.
  // A LinkDown ends the training. The far end has left whatever we
  // answered, and we train again at once with a new round.
  assign leave_training = training && (!(i_enable && i_train_ok) || rx_down);
  assign go_up = training && !leave_training && rx_good && i_rx_ctrl_hdr.ack
      && i_rx_ctrl_hdr.echo == round_r;
  assign log_mismatch = training && rx_bad && !mismatch_r;

  // Leaving UP, local disable first
  always_comb begin
    leave_up = 1'b0;
    reason   = LINKERR_TIMEOUT;
    log_down = 1'b0;
    if (up) begin
      if (!i_enable) begin
        leave_up = 1'b1;
      end else if (i_rx_rule_err) begin
        leave_up = 1'b1;
        reason   = LINKERR_RULE;
        log_down = 1'b1;
      end else if (rx_restart) begin
        leave_up = 1'b1;
        reason   = LINKERR_RESTART;
        log_down = 1'b1;
      end else if (rx_down) begin
        leave_up = 1'b1;
        reason   = LINKERR_DOWN;
        log_down = 1'b1;
      end else if (timeout) begin
        leave_up = 1'b1;
        reason   = LINKERR_TIMEOUT;
        log_down = 1'b1;
      end
    end
  end

  // The far end has left the session
  // After TRAINING or UP we train again only once a LinkDown or a LinkInit
  // with ack clear has come from the far end, the one of this cycle
  // included. Every LinkInit with ack set that the far end sent before is
  // then behind us, so a late one cannot bring a new training up against an
  // end that is in another session or has left the training it answered.
  assign far_event  = rx_down || rx_init && !i_rx_ctrl_hdr.ack;

  // A LinkInit in UP restarts the link unless it is a late ack of the round
  // we paired with
  assign rx_restart = rx_init && (!i_rx_ctrl_hdr.ack || i_rx_ctrl_hdr.round != paired_r);
  assign far_down   = far_down_r || far_event;

  // Waiting for the far end
  // Both LinkDowns of a link-down can be lost, in a cut of the PHY for
  // example, and an end that left TRAINING sends none. The silence counter
  // paces a LinkDown every 64 cycles while we wait, which sends the far end
  // into DOWN and then TRAINING, or restarts its training.
  assign waiting    = state_r == LINK_DOWN && i_enable && i_train_ok && !far_down;
  assign retry      = waiting && silent_r == '1;

  // State
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      LINK_DOWN: begin
        if (i_enable && i_train_ok && far_down) state_nxt = LINK_TRAINING;
      end
      LINK_TRAINING: begin
        if (leave_training) begin
          state_nxt = LINK_DOWN;
        end else if (go_up) begin
          state_nxt = LINK_UP;
        end
      end
      LINK_UP: begin
        if (leave_up) state_nxt = LINK_CLOSING;
      end
      LINK_CLOSING: begin
        if (close_seen_r && i_agent_closed && i_home_closed) state_nxt = LINK_DOWN;
      end
      default: state_nxt = LINK_DOWN;
    endcase
  end

  // CTRL flit of this cycle
  // Leaving TRAINING sends nothing. A LinkDown there could reach the far end
  // after it had trained again and let it take that as the end of a later
  // session. A far end that went UP on our ack times out, restarts on our
  // next LinkInit or leaves on the LinkDown we repeat while we wait in DOWN.
  assign send_down = leave_up || retry;
  assign send_init = training && !leave_training && (quiet_r == '1 || new_far);
  assign send_idle = up && !leave_up && quiet_r == '1;

  always_comb begin
    ctrl_hdr = '0;
    if (send_down) begin
      ctrl_hdr.kind = CTRL_DOWN;
    end else if (send_init) begin
      ctrl_hdr.kind     = CTRL_INIT;
      ctrl_hdr.ack      = got_init_r || first_good;
      ctrl_hdr.socket   = i_socket;
      ctrl_hdr.sock_bit = i_sock_bit;
      ctrl_hdr.round    = round_r;
      ctrl_hdr.echo     = new_far ? i_rx_ctrl_hdr.round : got_init_r ? far_round_r : '0;
    end else begin
      ctrl_hdr.kind = CTRL_IDLE;
    end
  end

  assign o_ctrl_valid = send_down || send_init || send_idle;
  assign o_ctrl_flit  = '{head: 1'b1, tail: 1'b1, payload: cz_payload_t'(ctrl_hdr)};

  // Spacing and silence counters
  // Outside TRAINING and UP the spacing count rests at its top, so the first
  // LinkInit of a training goes out in its first cycle.
  always_comb begin
    quiet_nxt  = '1;
    silent_nxt = '0;
    if (state_nxt == LINK_TRAINING || state_nxt == LINK_UP) begin
      if (i_tx_sent) begin
        quiet_nxt = '0;
      end else if (quiet_r != '1) begin
        quiet_nxt = quiet_r + 1'b1;
      end
    end
    if ((up && state_nxt == LINK_UP && !rx_heard) || waiting) begin
      silent_nxt = silent_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= LINK_DOWN;
      quiet_r        <= '1;
      silent_r       <= '0;
      got_init_r     <= 1'b0;
      init_sent_r    <= 1'b0;
      round_r        <= '0;
      far_round_r    <= '0;
      paired_r       <= '0;
      mismatch_r     <= 1'b0;
      close_seen_r   <= 1'b0;
      far_down_r     <= 1'b1;
      err_valid_r    <= 1'b0;
      err_reason_r   <= LINKERR_TIMEOUT;
      downs_inc_r    <= 1'b0;
      link_err_inc_r <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      quiet_r    <= quiet_nxt;
      silent_r   <= silent_nxt;
      got_init_r <= state_nxt == LINK_TRAINING && (got_init_r || first_good);
      init_sent_r <= state_nxt == LINK_TRAINING && (init_sent_r || send_init);
      if (state_r == LINK_DOWN && state_nxt == LINK_TRAINING) round_r <= round_r + 1'b1;
      if (new_far) far_round_r <= i_rx_ctrl_hdr.round;
      if (go_up) paired_r <= i_rx_ctrl_hdr.round;
      mismatch_r   <= state_nxt == LINK_TRAINING && (mismatch_r || training && rx_bad);
      close_seen_r <= state_r == LINK_CLOSING && state_nxt == LINK_CLOSING;
      if (state_nxt == LINK_DOWN || state_nxt == LINK_CLOSING) begin
        far_down_r <= training || up ? far_event : far_down;
      end else begin
        far_down_r <= state_nxt == LINK_TRAINING;
      end
      err_valid_r <= log_down || log_mismatch;
      if (log_down) begin
        err_reason_r <= reason;
      end else if (log_mismatch) begin
        err_reason_r <= LINKERR_MISMATCH;
      end
      downs_inc_r    <= log_down;
      link_err_inc_r <= log_mismatch || (log_down && reason == LINKERR_RULE);
    end
  end

  assign o_state = state_r;
  assign o_up = up;
  assign o_mismatch = mismatch_r;
  assign o_downs_inc = downs_inc_r;
  assign o_link_err_inc = link_err_inc_r;
  assign o_err_valid = err_valid_r;
  assign o_err = '{code: ERR_LINK, msg: cz_msg_e'(err_reason_r), line: '0};

  // Assertions
  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(state_r));
  // The transmit side holds its sent flag low in reset, before the state clears
  a_ctrl_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_ctrl_valid |-> i_tx_sent);
  a_up_from_training :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_nxt == LINK_UP && !up |-> training && rx_good && i_rx_ctrl_hdr.ack
      && i_rx_ctrl_hdr.echo == round_r);
  a_up_after_init_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_nxt == LINK_UP && !up |-> init_sent_r);
  a_init_sent_in_training :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_sent_r |-> training);
  a_down_leaves_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up && state_nxt != LINK_UP |-> o_ctrl_valid && ctrl_hdr.kind == CTRL_DOWN);
  a_init_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      training && !leave_training && quiet_r == '1 |-> send_init);
  a_one_log :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(log_down && log_mismatch));
  a_mismatch_in_training :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mismatch_r |-> training);
  a_train_after_far_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) training |-> far_down_r);
  a_silent_in_up_or_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      silent_r != '0 |-> up || state_r == LINK_DOWN && !far_down_r);
  a_down_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctrl_valid && ctrl_hdr.kind == CTRL_DOWN |-> leave_up || waiting);
  a_retry_paced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && waiting && silent_r == '0 ##1 waiting [* 63] |-> retry);

endmodule

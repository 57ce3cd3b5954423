// One link end's state machine with the checks of its recovery rule: a
// LinkDown leaves only as the end leaves UP or while it waits in DOWN, a
// waiting end sends one at least every 64 cycles, and a LinkDown ends a
// training. The model of the far end's last event is kept from the flits.
module cz_sock_link_retry_fv (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_socket,
    input  logic                       [5:0] i_sock_bit,
    input  logic                             i_enable,
    input  logic                             i_train_ok,
    input  logic                             i_agent_closed,
    input  logic                             i_home_closed,
    input  logic                             i_rx_valid,
    input  logic                             i_rx_credit,
    input  logic                             i_rx_ctrl,
    input  cz_sock_pkg::cz_sock_ctrl_t       i_rx_ctrl_hdr,
    input  logic                             i_rx_rule_err,
    input  logic                             i_tx_other,
    output logic                       [6:0] o_ok
);

  import cz_pkg::*;
  import cz_sock_pkg::*;

  localparam int unsigned RETRY_CYCLES = 64;
  localparam int unsigned RUN_W = 7;

  logic                 ctrl_valid;
  cz_flit_t             ctrl_flit;
  cz_sock_ctrl_t        ctrl_hdr;
  cz_link_state_e       state;
  logic                 tx_sent;

  // verilog_format: off
  /* verilator lint_off UNUSEDSIGNAL */
  logic        up;
  logic        mismatch;
  logic        downs_inc;
  logic        link_err_inc;
  logic        err_valid;
  cz_err_rec_t err;
  /* verilator lint_on UNUSEDSIGNAL */
  // verilog_format: on

  // The transmit side always takes a CTRL flit, and other flits only while UP
  assign tx_sent = ctrl_valid || i_tx_other && state == LINK_UP;

  cz_sock_link_ctrl u_ctrl (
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
      .i_tx_sent     (tx_sent),
      .o_ctrl_valid  (ctrl_valid),
      .o_ctrl_flit   (ctrl_flit),
      .o_state       (state),
      .o_up          (up),
      .o_mismatch    (mismatch),
      .o_downs_inc   (downs_inc),
      .o_link_err_inc(link_err_inc),
      .o_err_valid   (err_valid),
      .o_err         (err)
  );

  // The far end's LinkDown or LinkInit with ack clear since the end left
  // TRAINING or UP, that of this cycle included
  logic             rx_down;
  logic             far_event;
  logic             far_left_r;
  logic             in_session;
  logic             waiting;
  logic             down_out;
  logic             was_up_r;
  logic             was_waiting_r;
  logic             was_training_r;
  logic             was_rx_down_r;
  logic [RUN_W-1:0] wait_run_r;

  assign ctrl_hdr = cz_sock_ctrl_t'(ctrl_flit.payload);
  assign rx_down = i_rx_ctrl && i_rx_ctrl_hdr.kind == CTRL_DOWN;
  assign far_event = rx_down || i_rx_ctrl && i_rx_ctrl_hdr.kind == CTRL_INIT && !i_rx_ctrl_hdr.ack;
  assign in_session = state == LINK_TRAINING || state == LINK_UP;
  assign waiting = state == LINK_DOWN && i_enable && i_train_ok && !(far_left_r || far_event);
  assign down_out = ctrl_valid && ctrl_hdr.kind == CTRL_DOWN;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      far_left_r     <= 1'b1;
      was_up_r       <= 1'b0;
      was_waiting_r  <= 1'b0;
      was_training_r <= 1'b0;
      was_rx_down_r  <= 1'b0;
      wait_run_r     <= '0;
    end else begin
      far_left_r     <= in_session ? far_event : far_left_r || far_event;
      was_up_r       <= state == LINK_UP;
      was_waiting_r  <= waiting;
      was_training_r <= state == LINK_TRAINING;
      was_rx_down_r  <= rx_down;
      wait_run_r     <= waiting && !down_out ? wait_run_r + 1'b1 : '0;
    end
  end

  // Checks, each a bit of o_ok
  always_comb begin
    // A LinkDown leaves UP, or the end waits for the far end
    o_ok[0] = !down_out || state == LINK_UP || waiting;
    // A waiting end sends a LinkDown in its 64th cycle of waiting at most
    o_ok[1] = !(waiting && 32'(wait_run_r) >= RETRY_CYCLES - 1) || down_out;
    o_ok[2] = 32'(wait_run_r) < RETRY_CYCLES;
    // A LinkDown ends a training
    o_ok[3] = !(was_training_r && was_rx_down_r) || state == LINK_DOWN;
    // A waiting end stays in DOWN
    o_ok[4] = !was_waiting_r || state == LINK_DOWN;
    // The state machine keeps the far end's event and the wait as the
    // model does
    o_ok[5] = in_session || u_ctrl.far_down_r == far_left_r;
    o_ok[6] = state != LINK_DOWN || 32'(u_ctrl.silent_r) == 32'(wait_run_r);
  end

endmodule

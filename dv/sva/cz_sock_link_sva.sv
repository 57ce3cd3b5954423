// Link layer checker, bound into every cz_sock_link. It carries the
// properties of the link proof at one end: credit counts kept from the port
// pair stay within the class table, every flit taken while UP leaves
// unchanged and in order, the link-up and keep-alive timing holds, and an
// end that waits in DOWN for the far end repeats its LinkDown.
module cz_sock_link_sva #(
    parameter int unsigned LINK_DELAY = 8
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_enable,
    input logic                              i_train_ok,
    input cz_sock_pkg::cz_link_state_e       o_state,
    input logic                              o_sock_tx_valid,
    input cz_sock_pkg::cz_sock_class_e       o_sock_tx_class,
    input cz_pkg::cz_flit_t                  o_sock_tx_flit,
    input logic                        [2:0] i_sock_tx_credit,
    input logic                              i_sock_rx_valid,
    input cz_sock_pkg::cz_sock_class_e       i_sock_rx_class,
    input cz_pkg::cz_flit_t                  i_sock_rx_flit,
    input logic                        [2:0] o_sock_rx_credit,
    input logic                              i_req_valid,
    input logic                              o_req_ready,
    input cz_pkg::cz_flit_t                  i_req_flit,
    input logic                              i_snp_valid,
    input logic                              o_snp_ready,
    input cz_pkg::cz_flit_t                  i_snp_flit,
    input logic                              i_rsph_valid,
    input logic                              o_rsph_ready,
    input cz_pkg::cz_flit_t                  i_rsph_flit,
    input logic                              i_rspa_valid,
    input logic                              o_rspa_ready,
    input cz_pkg::cz_flit_t                  i_rspa_flit,
    input logic                              i_line_credit,
    input logic                              o_req_rx_valid,
    input cz_pkg::cz_flit_t                  o_req_rx_flit,
    input logic                              o_snp_rx_valid,
    input cz_pkg::cz_flit_t                  o_snp_rx_flit,
    input logic                              o_rsph_rx_valid,
    input logic                              i_rsph_rx_ready,
    input cz_pkg::cz_flit_t                  o_rsph_rx_flit,
    input logic                              o_rspa_rx_valid,
    input logic                              i_rspa_rx_ready,
    input cz_pkg::cz_flit_t                  o_rspa_rx_flit,
    input logic                              i_req_credit_ret,
    input logic                              i_snp_credit_ret,
    input logic                              ctrl_valid,
    input logic                              rsp_write
);

  import cz_pkg::*;
  import cz_sock_pkg::*;

  localparam int unsigned RSP_SLOTS = cz_rsp_credits(LINK_DELAY);
  localparam int unsigned REQ = 0;
  localparam int unsigned SNP = 1;
  localparam int unsigned RSP = 2;
  localparam int unsigned STARTUP = SNP_CREDITS;
  localparam int unsigned RETRY_CYCLES = 64;

  function automatic int unsigned full(input int unsigned c);
    return c == REQ ? REQ_CREDITS : c == SNP ? SNP_CREDITS : RSP_SLOTS;
  endfunction

  function automatic logic [SKIND_W-1:0] kind_of(input cz_flit_t flit);
    cz_sock_hdr_t hdr;
    hdr = cz_sock_hdr_t'(flit.payload);
    return hdr.kind;
  endfunction

  function automatic logic dirty_of(input cz_flit_t flit);
    cz_sock_hdr_t hdr;
    hdr = cz_sock_hdr_t'(flit.payload);
    return hdr.dirty;
  endfunction

  logic                 up;
  logic                 was_up_r;
  logic           [2:0] credit_in_r;
  logic           [2:0] accepted;
  cz_flit_t             accepted_flit;
  cz_sock_class_e       accepted_class;
  logic                 expect_r;
  cz_flit_t             expect_flit_r;
  cz_sock_class_e       expect_class_r;
  logic           [2:0] sent_spend;
  logic           [2:0] can_send;
  logic           [2:0] tx_open_r;
  int unsigned          send_credits_r [3];
  int unsigned          returned_r     [3];
  int unsigned          freed_r        [3];
  logic           [2:0] freed;
  logic                 rsp_src_home_r;
  int unsigned          lines_out_r;
  int unsigned          up_cycles_r;
  int unsigned          tx_quiet_r;
  int unsigned          rx_quiet_r;
  int unsigned          init_quiet_r;
  cz_flit_t             rsp_shadow     [$];
  logic                 rsp_home_r;

  // Receive register as the checker sees it
  logic                 rx_valid_r;
  cz_sock_class_e       rx_class_r;
  cz_flit_t             rx_flit_r;

  // Whether the far end has shown that it left, as the state machine keeps it
  cz_sock_ctrl_t        rx_ctrl;
  cz_sock_ctrl_t        tx_ctrl;
  logic                 rx_down;
  logic                 far_event;
  logic                 far_left_r;
  logic                 in_session;
  logic                 waiting;
  logic                 was_waiting_r;
  int unsigned          wait_run_r;
  logic                 down_out;

  assign up = o_state == LINK_UP;
  assign freed[REQ] = i_req_credit_ret;
  assign freed[SNP] = i_snp_credit_ret;
  assign freed[RSP] = o_rsph_rx_valid && i_rsph_rx_ready || o_rspa_rx_valid && i_rspa_rx_ready;

  // Flits taken from the transmit streams while UP
  always_comb begin
    accepted = '0;
    accepted_flit = '0;
    accepted_class = SCLASS_REQ;
    if (i_req_valid && o_req_ready) begin
      accepted[REQ]  = 1'b1;
      accepted_flit  = i_req_flit;
      accepted_class = SCLASS_REQ;
    end
    if (i_snp_valid && o_snp_ready) begin
      accepted[SNP]  = 1'b1;
      accepted_flit  = i_snp_flit;
      accepted_class = SCLASS_SNP;
    end
    if (i_rsph_valid && o_rsph_ready || i_rspa_valid && o_rspa_ready) begin
      accepted[RSP]  = 1'b1;
      accepted_flit  = i_rsph_valid && o_rsph_ready ? i_rsph_flit : i_rspa_flit;
      accepted_class = SCLASS_RSP;
    end
  end

  // Spends, counted from the flits taken
  assign sent_spend[REQ] = up && accepted[REQ] && i_req_flit.head;
  assign sent_spend[SNP] = up && accepted[SNP] && i_snp_flit.head;
  assign sent_spend[RSP] = up && accepted[RSP];

  // Whether a class could send: the next flit of its packet, or a head with
  // its credits (the one that arrived last cycle included)
  for (genvar c = 0; c < 3; c++) begin : g_can
    logic has_credit;
    assign has_credit = send_credits_r[c] != 0 || credit_in_r[c];
    if (c == REQ) begin : g_req
      assign can_send[c] = i_req_valid && (tx_open_r[c] || has_credit && (!cz_sock_req_has_line(
          kind_of(i_req_flit), dirty_of(i_req_flit)
      ) || lines_out_r < LINE_CREDITS));
    end else if (c == SNP) begin : g_snp
      assign can_send[c] = i_snp_valid && (tx_open_r[c] || has_credit);
    end else begin : g_rsp
      assign can_send[c] = has_credit && (tx_open_r[c] ? (rsp_src_home_r ? i_rsph_valid
          : i_rspa_valid) : i_rsph_valid || i_rspa_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      was_up_r <= 1'b0;
      credit_in_r <= '0;
      expect_r <= 1'b0;
      tx_open_r <= '0;
      lines_out_r <= 0;
      up_cycles_r <= 0;
      tx_quiet_r <= 0;
      rx_quiet_r <= 0;
      init_quiet_r <= 0;
      rsp_shadow.delete();
      for (int unsigned c = 0; c < 3; c++) begin
        send_credits_r[c] <= 0;
        returned_r[c] <= 0;
        freed_r[c] <= 0;
      end
    end else begin
      was_up_r <= up;
      credit_in_r <= i_sock_tx_credit;
      expect_r <= up && accepted != '0;
      expect_flit_r <= accepted_flit;
      expect_class_r <= accepted_class;
      up_cycles_r <= up ? up_cycles_r + 1 : 0;
      tx_quiet_r <= up && !o_sock_tx_valid ? tx_quiet_r + 1 : 0;
      rx_quiet_r <= up && !i_sock_rx_valid && i_sock_tx_credit == '0 ? rx_quiet_r + 1 : 0;
      init_quiet_r <= o_state == LINK_TRAINING && !(o_sock_tx_valid
          && o_sock_tx_class == SCLASS_CTRL) ? init_quiet_r + 1 : 0;
      for (int unsigned c = 0; c < 3; c++) begin
        if (!up) begin
          send_credits_r[c] <= 0;
          returned_r[c] <= 0;
          freed_r[c] <= 0;
          tx_open_r[c] <= 1'b0;
        end else begin
          send_credits_r[c] <= send_credits_r[c] + 32'(credit_in_r[c]) - 32'(sent_spend[c]);
          returned_r[c] <= returned_r[c] + 32'(o_sock_rx_credit[c]);
          freed_r[c] <= freed_r[c] + 32'(freed[c]);
          if (accepted[c]) tx_open_r[c] <= !accepted_flit.tail;
        end
      end
      if (accepted[RSP] && !tx_open_r[RSP]) rsp_src_home_r <= i_rsph_valid && o_rsph_ready;
      if (!up) begin
        lines_out_r <= 0;
      end else begin
        lines_out_r <= lines_out_r + 32
            '(sent_spend[REQ] && cz_sock_req_has_line(kind_of(i_req_flit), dirty_of(i_req_flit))) -
            32'(i_line_credit);
      end

      // RSP buffer in arrival order
      if (!up) begin
        rsp_shadow.delete();
      end else begin
        if (o_rsph_rx_valid && i_rsph_rx_ready || o_rspa_rx_valid && i_rspa_rx_ready) begin
          void'(rsp_shadow.pop_front());
        end
        if (rsp_write) rsp_shadow.push_back(rx_flit_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_valid_r <= 1'b0;
    end else begin
      rx_valid_r <= i_sock_rx_valid;
      rx_class_r <= i_sock_rx_class;
      rx_flit_r  <= i_sock_rx_flit;
    end
  end

  // Far end's LinkDown or LinkInit with ack clear, and the wait in DOWN
  assign rx_ctrl = cz_sock_ctrl_t'(rx_flit_r.payload);
  assign rx_down = rx_valid_r && rx_class_r == SCLASS_CTRL && rx_ctrl.kind == CTRL_DOWN;
  assign far_event = rx_down
      || rx_valid_r && rx_class_r == SCLASS_CTRL && rx_ctrl.kind == CTRL_INIT && !rx_ctrl.ack;
  assign in_session = o_state == LINK_TRAINING || o_state == LINK_UP;
  assign waiting = o_state == LINK_DOWN && i_enable && i_train_ok && !(far_left_r || far_event);
  assign tx_ctrl = cz_sock_ctrl_t'(o_sock_tx_flit.payload);
  assign down_out = o_sock_tx_valid && o_sock_tx_class == SCLASS_CTRL && tx_ctrl.kind == CTRL_DOWN;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      far_left_r <= 1'b1;
      was_waiting_r <= 1'b0;
      wait_run_r <= 0;
    end else begin
      far_left_r <= in_session ? far_event : far_left_r || far_event;
      was_waiting_r <= waiting;
      wait_run_r <= !waiting ? 0 : down_out ? 1 : wait_run_r + 1;
    end
  end

  // Reset and states
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_sock_tx_valid && o_sock_rx_credit == '0);
  a_no_credit_outside_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sock_rx_credit != '0 |-> was_up_r);
  a_no_push_outside_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_rx_valid || o_snp_rx_valid || o_rsph_rx_valid || o_rspa_rx_valid |-> up);
  a_only_ctrl_outside_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sock_tx_valid && o_sock_tx_class != SCLASS_CTRL |-> was_up_r);

  // Credits: the send count never goes negative or over the class figure,
  // and the end never returns more than it holds
  for (genvar c = 0; c < 3; c++) begin : g_credit_checks
    a_send_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sent_spend[c] |-> send_credits_r[c] != 0 || credit_in_r[c]);
    a_send_credit_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        up |-> send_credits_r[c] + 32'(credit_in_r[c]) <= full(
        c
    ));
    a_return_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) returned_r[c] <= full(c) + freed_r[c]);
  end

  a_line_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lines_out_r <= LINE_CREDITS);

  // Credits start in the first cycle after UP, one per class per cycle
  a_startup_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up && up_cycles_r >= 1 && up_cycles_r <= STARTUP |-> o_sock_rx_credit == '1);

  // A class that can send is never held up by one that cannot. The link's
  // readies are low in reset, before the state clears.
  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && up && !ctrl_valid && can_send != '0 |-> accepted != '0);

  // Every flit taken while UP leaves in the next cycle, unchanged, and
  // packets of one class never interleave on the link
  a_sent_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      expect_r |-> o_sock_tx_valid && o_sock_tx_flit == expect_flit_r
      && o_sock_tx_class == expect_class_r);
  a_sent_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sock_tx_valid && o_sock_tx_class != SCLASS_CTRL |-> expect_r);
  a_ctrl_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sock_tx_valid && o_sock_tx_class == SCLASS_CTRL |-> o_sock_tx_flit.head
      && o_sock_tx_flit.tail);

  // While the end stays UP every credited flit that arrives is passed on,
  // or the link goes down on it
  a_req_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && up && rx_valid_r && rx_class_r == SCLASS_REQ
      && !(o_req_rx_valid && o_req_rx_flit == rx_flit_r) |=> !up);
  a_snp_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && up && rx_valid_r && rx_class_r == SCLASS_SNP
      && !(o_snp_rx_valid && o_snp_rx_flit == rx_flit_r) |=> !up);
  a_rsp_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && up && rx_valid_r && rx_class_r == SCLASS_RSP && !rsp_write |=> !up);

  // The RSP buffer hands out its flits in arrival order, each packet to the
  // part its kind names, and holds at most its slots
  always_ff @(posedge i_clk) begin
    if (i_rst_n && up && (o_rsph_rx_valid || o_rspa_rx_valid) && o_rsph_rx_flit.head) begin
      rsp_home_r <= kind_of(o_rsph_rx_flit) <= RSP_LAST_HOME_KIND;
    end
  end

  a_rsp_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up && (o_rsph_rx_valid || o_rspa_rx_valid) |-> rsp_shadow.size() != 0
      && o_rsph_rx_flit == rsp_shadow[0] && o_rspa_rx_flit == rsp_shadow[0]);
  a_rsp_part :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up && (o_rsph_rx_valid || o_rspa_rx_valid) |-> o_rsph_rx_valid == (o_rsph_rx_flit.head
      ? kind_of(
      o_rsph_rx_flit
  ) <= RSP_LAST_HOME_KIND : rsp_home_r));
  a_rsp_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_shadow.size() <= RSP_SLOTS);

  // Keep-alive and time-out
  a_keepalive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) up |-> tx_quiet_r <= 15);
  a_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) up |-> rx_quiet_r <= 64);
  a_init_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_quiet_r <= 16);

  // Recovery: a LinkDown leaves as the end leaves UP, or while it waits in
  // DOWN, and then at least once in every 64 cycles of waiting. A LinkDown
  // ends a training.
  a_down_when :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) down_out |-> was_up_r || was_waiting_r);
  a_down_repeated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && waiting && wait_run_r == RETRY_CYCLES - 1 |=> down_out);
  a_down_ends_training :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_state == LINK_TRAINING && rx_down |=> o_state == LINK_DOWN);

endmodule

bind cz_sock_link cz_sock_link_sva #(
    .LINK_DELAY(LINK_DELAY)
) u_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_enable        (i_enable),
    .i_train_ok      (i_train_ok),
    .o_state         (o_state),
    .o_sock_tx_valid (o_sock_tx_valid),
    .o_sock_tx_class (o_sock_tx_class),
    .o_sock_tx_flit  (o_sock_tx_flit),
    .i_sock_tx_credit(i_sock_tx_credit),
    .i_sock_rx_valid (i_sock_rx_valid),
    .i_sock_rx_class (i_sock_rx_class),
    .i_sock_rx_flit  (i_sock_rx_flit),
    .o_sock_rx_credit(o_sock_rx_credit),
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
    .i_snp_credit_ret(i_snp_credit_ret),
    .ctrl_valid      (ctrl_valid),
    .rsp_write       (u_rx.take[2])
);

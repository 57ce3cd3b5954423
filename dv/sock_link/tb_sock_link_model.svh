// Per-cycle models of the link testbench, run at each rising edge

task automatic get_settings();
  if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
  if (!$value$plusargs("PACKETS=%d", num_packets)) num_packets = 300;
  if (!$value$plusargs("GAP_PCT=%d", gap_pct)) gap_pct = 30;
  if (!$value$plusargs("HOLD_PCT=%d", hold_pct)) hold_pct = 2;
  if (!$value$plusargs("READY_PCT=%d", ready_pct)) ready_pct = 70;
  if (!$value$plusargs("REQ_HOLD=%d", req_hold_max)) req_hold_max = 120;
  if (!$value$plusargs("SNP_HOLD=%d", snp_hold_max)) snp_hold_max = 80;
  if (!$value$plusargs("ANSWER=%d", answer_max)) answer_max = 60;
  if (!$value$plusargs("PHY_EXTRA=%d", phy_extra)) phy_extra = 0;
  if (!$value$plusargs("RESETS=%d", num_resets)) num_resets = 4;
  if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 300000;
  if (!$value$plusargs("IDLE_LIMIT=%d", idle_limit)) idle_limit = 5000;
  if (!$value$plusargs("TRACE=%d", trace_until)) trace_until = 0;
  enable_in_reset = $test$plusargs("ENABLE_IN_RESET");
endtask

task automatic model_init();
  board = new();
  next_serial = 1;
  cycle = 0;
  last_progress = 0;
  session_up = 1'b0;
  for (int e = 0; e < ENDS; e++) begin
    phy[e] = new(LINK_DELAY + phy_extra);
    phy[e].hold_pct = hold_pct;
    rst_req[e] = 1'b0;
    rst_n[e] = 1'b0;
    socket[e] = 1'(e);
    sock_bit[e] = 6'(SOCK_BIT_RESET);
    enable[e] = 1'b0;
    train_ok[e] = 1'b1;
    in_valid[e] = 1'b0;
    in_class[e] = SCLASS_REQ;
    in_flit[e] = '0;
    in_credit[e] = 3'b000;
    line_credit[e] = 1'b0;
    req_credit_ret[e] = 1'b0;
    snp_credit_ret[e] = 1'b0;
    rsph_rx_ready[e] = 1'b0;
    rspa_rx_ready[e] = 1'b0;
    agent_closed[e] = 1'b1;
    home_closed[e] = 1'b1;
    hold_answers[e] = 1'b0;
    hold_req_trk[e] = 1'b0;
    hold_snp_trk[e] = 1'b0;
    rsph_ready_pct[e] = ready_pct;
    rspa_ready_pct[e] = ready_pct;
    agent_close_delay[e] = 0;
    home_close_delay[e] = 0;
    req_mode[e] = REQ_ANY;
    first_cycle_flit[e] = 1'b1;
    req_trk_peak[e] = 0;
    snp_trk_peak[e] = 0;
    open_lines_peak[e] = 0;
    inits_sent[e] = 0;
    idles_sent[e] = 0;
    downs_sent[e] = 0;
    retries_sent[e] = 0;
    flit_gap_max[e] = 0;
    training_exits[e] = 0;
    up_lag_max[e] = 0;
    up_entries[e] = 0;
    up_exits[e] = 0;
    downs_seen[e] = 0;
    link_errs_seen[e] = 0;
    expect_downs[e] = 0;
    expect_link_errs[e] = 0;
    closing_longest[e] = 0;
    credit_out_not_up[e] = 0;
    rsp_flits_sent[e] = 0;
    first_up_cycle[e] = -1;
    first_credit_in[e] = -1;
    first_credit_out[e] = -1;
    for (int s = 0; s < STREAMS; s++) begin
      current[e][s] = null;
      current_pos[e][s] = 0;
      gen_left[e][s] = 0;
      gen_back_to_back[e][s] = 1'b0;
      st_valid[e][s] = 1'b0;
      st_flit[e][s] = '0;
    end
    end_reset(e);
  end
endtask

// Model state of one end that its own reset clears
task automatic end_reset(input int e);
  state_prev[e] = LINK_DOWN;
  state_run[e] = 0;
  up_run[e] = 0;
  training_since[e] = -1;
  last_up_exit[e] = -1000;
  last_rx_cycle[e] = cycle;
  last_rx_flit[e] = cycle;
  last_retry[e] = -1;
  silent_run[e] = 0;
  last_init_cycle[e] = -1;
  first_init_cycle[e] = -1;
  first_ack_cycle[e] = -1;
  first_init_ack[e] = 1'b0;
  ack_sent_at[e] = -1;
  ack_got_at[e] = -1;
  spec_up_at[e] = -1;
  last_training_exit[e] = -1000;
  last_close_flit[e] = -1000;
  last_session_exit[e] = -1;
  own_round[e] = -1;
  own_round_sent_at[e] = -1;
  pending_init_at[e] = -1;
  first_good_init[e] = -1;
  closing_cycles[e] = 0;
  closed_prev[e] = 1'b1;
  open_lines[e] = 0;
  rsph_held[e] = 1'b0;
  rspa_held[e] = 1'b0;
  req_trk_free[e].delete();
  snp_trk_free[e].delete();
  req_owed[e]  = 0;
  snp_owed[e]  = 0;
  line_owed[e] = 0;
  answers[e].delete();
  answer_due[e].delete();
  for (int c = 0; c < SOCK_CREDIT_CLASSES; c++) begin
    tb_credits[e][c] = 0;
    pkt_open[e][c]   = 1'b0;
    pkt_left[e][c]   = 0;
  end
  for (int s = 0; s < STREAMS; s++) begin
    current[e][s] = null;
    current_pos[e][s] = 0;
  end
endtask


// New packet for a transmit stream
function automatic link_packet make_packet(input int e, input int s);
  logic [SKIND_W-1:0] kind;
  logic dirty;
  link_packet packet;
  dirty = 1'($urandom);
  kind  = random_kind(s);
  if (s == STREAM_REQ && req_mode[e] != REQ_ANY) begin
    while (cz_sock_req_has_line(
        kind, dirty
    ) != (req_mode[e] == REQ_DATA)) begin
      kind  = random_kind(s);
      dirty = 1'($urandom);
    end
  end
  packet = new(next_serial, s, kind, dirty, 1'b0);
  next_serial++;
  return packet;
endfunction

// What each end sends, receives as credits and reports
task automatic monitor_step();
  bit up_now;
  cz_sock_ctrl_t in_ctrl;
  for (int e = 0; e < ENDS; e++) begin
    here[e] = $sformatf("cycle %0d: end %s", cycle, end_names[e]);
    if (rst_n[e] !== 1'b1) begin
      if (state_prev[e] == LINK_UP || state_prev[e] == LINK_CLOSING) board.session_break();
      if (reset_run[e] > 0 && (out_valid[e] !== 1'b0 || out_credit[e] !== 3'b000)) begin
        fail($sformatf("%s sends during reset", here[e]));
      end
      end_reset(e);
      reset_run[e]++;
      continue;
    end
    reset_run[e] = 0;
    if ($isunknown(
            out_valid[e]
        ) || $isunknown(
            out_credit[e]
        ) || $isunknown(
            state[e]
        ) || $isunknown(
            err_valid[e]
        ) || $isunknown(
            downs_inc[e]
        ) || $isunknown(
            link_err_inc[e]
        )) begin
      fail($sformatf("%s drives an unknown control output", here[e]));
      continue;
    end
    state_step(e);
    if (out_valid[e]) begin
      send_step(e);
    end else begin
      silent_run[e]++;
    end
    init_in_step(e);
    if (state[e] == LINK_UP && state_prev[e] != LINK_UP) up_lag_step(e);
    credit_in_step(e);
    if (state[e] == LINK_UP && up_run[e] > 18 && silent_run[e] >= 16) begin
      fail($sformatf("%s sent nothing for %0d cycles while UP", here[e], silent_run[e]));
      silent_run[e] = 0;
    end
    if (state[e] == LINK_TRAINING && training_since[e] >= 0
        && cycle - (last_init_cycle[e] > training_since[e] ? last_init_cycle[e] : training_since[e]) > 17) begin
      fail($sformatf("%s sent no LinkInit for 17 cycles in TRAINING", here[e]));
      last_init_cycle[e] = cycle;
    end
    if (out_credit[e] != 3'b000) begin
      if (first_credit_out[e] < 0) first_credit_out[e] = cycle;
      if (state[e] != LINK_UP && state_prev[e] != LINK_UP) begin
        credit_out_not_up[e]++;
        fail($sformatf("%s returns credits %b while %s", here[e], out_credit[e], state[e].name()));
      end
    end
    // Credits alone count as a sign of life, and flit-free runs are kept
    // for the paced PHY
    if (in_valid[e] || in_credit[e] != 3'b000) last_rx_cycle[e] = cycle;
    if (in_valid[e] || state[e] != LINK_UP) begin
      last_rx_flit[e] = cycle;
    end else if (cycle - last_rx_flit[e] > flit_gap_max[e]) begin
      flit_gap_max[e] = cycle - last_rx_flit[e];
    end
    if (in_valid[e] && in_class[e] == SCLASS_CTRL) begin
      in_ctrl = in_flit[e].payload;
      if (in_ctrl.kind == CTRL_DOWN || (in_ctrl.kind == CTRL_INIT && !in_ctrl.ack)) begin
        last_close_flit[e] = cycle;
      end
    end
    if (cycle < trace_until) trace_step(e);
    status_step(e);
    state_prev[e]  = state[e];
    closed_prev[e] = agent_closed[e] && home_closed[e];
  end
  up_now = rst_n[0] && rst_n[1] && state[0] == LINK_UP && state[1] == LINK_UP;
  if (session_up && !up_now) board.session_break();
  session_up = up_now;
endtask

// State changes of one end
task automatic state_step(input int e);
  if (state[e] == state_prev[e]) begin
    state_run[e]++;
  end else begin
    state_run[e] = 0;
    unique case ({
      state_prev[e], state[e]
    })
      {
        LINK_DOWN, LINK_TRAINING
      }, {
        LINK_TRAINING, LINK_DOWN
      }, {
        LINK_TRAINING, LINK_UP
      }, {
        LINK_UP, LINK_CLOSING
      }, {
        LINK_CLOSING, LINK_DOWN
      } :
      ;
      default:
      fail($sformatf("%s went from %s to %s", here[e], state_prev[e].name(), state[e].name()));
    endcase
  end
  if (state[e] == LINK_TRAINING && state_prev[e] != LINK_TRAINING) begin
    // Flits are seen here on the receive port, two cycles before the state
    // that they change
    if (last_session_exit[e] >= 0 && last_close_flit[e] < last_session_exit[e] - 2) begin
      fail($sformatf(
           "%s trained again without a LinkDown or LinkInit with ack clear since it left UP or TRAINING",
           here[e]
           ));
    end
    training_since[e] = cycle;
    own_round[e] = -1;
    own_round_sent_at[e] = -1;
    first_good_init[e] = -1;
    ack_sent_at[e] = -1;
    ack_got_at[e] = -1;
    spec_up_at[e] = -1;
  end
  if (state_prev[e] == LINK_TRAINING && state[e] != LINK_TRAINING) last_training_exit[e] = cycle;
  if ((state_prev[e] == LINK_TRAINING || state_prev[e] == LINK_UP) && state[e] != state_prev[e]
      && state[e] != LINK_UP) begin
    last_session_exit[e] = cycle;
  end
  if (state_prev[e] == LINK_TRAINING && state[e] == LINK_DOWN) training_exits[e]++;
  if (state[e] != LINK_TRAINING) training_since[e] = -1;
  if (state[e] == LINK_UP) begin
    up_run[e]++;
    if (state_prev[e] != LINK_UP) begin
      up_entries[e]++;
      if (first_up_cycle[e] < 0) first_up_cycle[e] = cycle;
      board.receiver_up(e);
      open_lines[e] = 0;
      for (int c = 0; c < SOCK_CREDIT_CLASSES; c++) pkt_open[e][c] = 1'b0;
      cover_hit("link_up");
    end
  end else begin
    up_run[e] = 0;
    if (state_prev[e] == LINK_UP) begin
      up_exits[e]++;
      spec_up_at[e]   = -1;
      last_up_exit[e] = cycle;
      answers[e].delete();
      answer_due[e].delete();
    end
  end

  // CLOSING ends only once both parts have closed
  if (state[e] == LINK_CLOSING) begin
    closing_cycles[e]++;
    if (closing_cycles[e] > closing_longest[e]) closing_longest[e] = closing_cycles[e];
  end else begin
    if (state_prev[e] == LINK_CLOSING) begin
      if (!closed_prev[e]) begin
        fail($sformatf("%s left CLOSING before the proxy agent and home closed", here[e]));
      end
      if (closing_cycles[e] > 20) cover_hit("link_closing_waited");
    end
    closing_cycles[e] = 0;
  end
endtask

// A LinkInit on the receive port is taken from the receive register in the
// next cycle, in the state the end has then
task automatic init_in_step(input int e);
  cz_sock_ctrl_t ctrl;
  if (pending_init_at[e] >= 0) init_taken_step(e);
  pending_init_at[e] = -1;
  ctrl = in_flit[e].payload;
  if (in_valid[e] && in_class[e] == SCLASS_CTRL && ctrl.kind == CTRL_INIT) begin
    pending_init[e] = ctrl;
    pending_init_at[e] = cycle;
  end
endtask

// A good LinkInit taken by an end. In TRAINING one that comes before the
// end's first LinkInit, or one with ack set that does not echo the end's
// round, belongs to an earlier session and is ignored.
task automatic init_taken_step(input int e);
  cz_sock_ctrl_t ctrl;
  longint at;
  ctrl = pending_init[e];
  at = pending_init_at[e];
  if (ctrl.socket == socket[e] || ctrl.sock_bit != sock_bit[e]) return;
  if (state[e] == LINK_TRAINING
      && (own_round_sent_at[e] < 0 || ctrl.ack && longint'(ctrl.echo) != own_round[e])) begin
    cover_hit("link_late_init_ignored");
    return;
  end
  if (state[e] == LINK_TRAINING && first_good_init[e] < 0) first_good_init[e] = at;
  if (!ctrl.ack || !(state[e] == LINK_TRAINING || state[e] == LINK_UP)) return;
  if (ack_got_at[e] < 0) ack_got_at[e] = at;
  up_event_step(e);
endtask

// The end goes UP once it has both sent and received a LinkInit with ack,
// in the later of the two cycles. A flit is sent a cycle before it is on
// the transmit port and received a cycle after it was on the receive port.
task automatic up_event_step(input int e);
  longint sent;
  longint got;
  if (spec_up_at[e] >= 0 || ack_sent_at[e] < 0 || ack_got_at[e] < 0) return;
  sent = ack_sent_at[e] - 1;
  got = ack_got_at[e] + 1;
  spec_up_at[e] = sent > got ? sent : got;
endtask

// STATE reads UP from the cycle after the one in which the end goes UP
task automatic up_lag_step(input int e);
  longint lag;
  if (spec_up_at[e] < 0) begin
    fail($sformatf("%s went UP without a LinkInit exchange", here[e]));
    return;
  end
  lag = cycle - spec_up_at[e];
  if (lag > up_lag_max[e]) up_lag_max[e] = lag;
  if (lag != 1) begin
    fail($sformatf("%s reads UP %0d cycles after the cycle it went UP in", here[e], lag));
  end
endtask

// Credits that reach an end count once it is UP
task automatic credit_in_step(input int e);
  if (spec_up_at[e] < 0 || cycle < spec_up_at[e]
      || !(state[e] == LINK_UP || state[e] == LINK_TRAINING)) begin
    for (int c = 0; c < SOCK_CREDIT_CLASSES; c++) tb_credits[e][c] = 0;
    return;
  end
  if (in_credit[e] != 3'b000 && first_credit_in[e] < 0) first_credit_in[e] = cycle;
  for (int c = 0; c < SOCK_CREDIT_CLASSES; c++) begin
    if (in_credit[e][c]) begin
      tb_credits[e][c]++;
      if (tb_credits[e][c] > int'(full_credits(c, LINK_DELAY))) begin
        fail($sformatf(
             "%s holds %0d credits of class %0d, more than the class has",
             here[e],
             tb_credits[e][c],
             c
             ));
      end
    end
  end
  if (line_credit[e] && open_lines[e] > 0) open_lines[e]--;
endtask

// One flit that an end puts on the link
task automatic send_step(input int e);
  cz_flit_t flit;
  cz_sock_ctrl_t ctrl;
  cz_sock_hdr_t hdr;
  int unsigned c;
  int unsigned silent;
  int unsigned data_flits;
  flit = out_flit[e];
  c = out_class[e];
  silent = silent_run[e];
  silent_run[e] = 0;
  if (c == SCLASS_CTRL) begin
    ctrl = flit.payload;
    if (!flit.head || !flit.tail) begin
      fail($sformatf("%s sent a CTRL flit without head and tail", here[e]));
    end
    unique case (ctrl.kind)
      CTRL_INIT: begin
        inits_sent[e]++;
        if (state_prev[e] == LINK_TRAINING) begin
          if (own_round[e] >= 0 && longint'(ctrl.round) != own_round[e]) begin
            fail($sformatf("%s changed its round from %0d to %0d within one training", here[e],
                           own_round[e], ctrl.round));
          end
          own_round[e] = longint'(ctrl.round);
          if (own_round_sent_at[e] < 0) own_round_sent_at[e] = cycle;
        end
        if (ctrl.socket != socket[e] || ctrl.sock_bit != sock_bit[e]) begin
          fail($sformatf(
               "%s sent LinkInit with socket %0d and SOCK_BIT %0d",
               here[e],
               ctrl.socket,
               ctrl.sock_bit
               ));
        end
        if (state[e] == LINK_UP && state_prev[e] == LINK_UP && up_run[e] > 2) begin
          fail($sformatf("%s sent LinkInit while UP", here[e]));
        end
        if (training_since[e] >= 0 && last_init_cycle[e] > training_since[e]
            && cycle - last_init_cycle[e] > 16) begin
          fail($sformatf("%s spaced LinkInits by %0d cycles", here[e], cycle - last_init_cycle[e]));
        end
        if (first_init_cycle[e] < 0) begin
          first_init_cycle[e] = cycle;
          first_init_ack[e]   = ctrl.ack;
        end
        if (ctrl.ack && first_ack_cycle[e] < 0) first_ack_cycle[e] = cycle;
        if (ctrl.ack && (state[e] == LINK_TRAINING || state[e] == LINK_UP)) begin
          if (ack_sent_at[e] < 0) begin
            ack_sent_at[e] = cycle;
            if (first_good_init[e] >= 0 && cycle != first_good_init[e] + 2) begin
              fail($sformatf(
                   "%s sent its first LinkInit with ack %0d cycles after the first good one arrived",
                   here[e],
                   cycle - first_good_init[e]
                   ));
            end
          end
          up_event_step(e);
        end
        last_init_cycle[e] = cycle;
      end
      CTRL_IDLE: begin
        idles_sent[e]++;
        if (state[e] != LINK_UP && state_prev[e] != LINK_UP) begin
          fail($sformatf("%s sent LinkIdle while %s", here[e], state[e].name()));
        end else if (silent != 15 && up_run[e] > 18) begin
          fail($sformatf("%s sent LinkIdle after %0d silent cycles", here[e], silent));
        end
        cover_hit("link_idle_sent");
      end
      CTRL_DOWN: begin
        // Leaving TRAINING sends nothing. A LinkDown goes out as the end
        // leaves UP, or every 64 cycles while it waits in DOWN.
        if (state[e] == LINK_UP || state_prev[e] == LINK_UP || cycle - last_up_exit[e] <= 2) begin
          downs_sent[e]++;
        end else if (state_prev[e] == LINK_DOWN) begin
          if (last_retry[e] >= 0 && cycle - last_retry[e] < 64) begin
            fail($sformatf("%s repeated its LinkDown after %0d cycles", here[e],
                           cycle - last_retry[e]));
          end
          retries_sent[e]++;
          last_retry[e] = cycle;
          cover_hit("link_down_repeated");
        end else begin
          fail($sformatf("%s sent LinkDown while %s", here[e], state[e].name()));
        end
      end
      default: begin
        fail($sformatf("%s sent CTRL kind %0d", here[e], ctrl.kind));
      end
    endcase
    return;
  end

  // Packets of the credited classes
  if (state[e] != LINK_UP && state_prev[e] != LINK_UP) begin
    fail($sformatf("%s sent a flit of class %0d while %s", here[e], c, state[e].name()));
  end
  if (flit.head) begin
    hdr = flit.payload;
    if (pkt_open[e][c]) begin
      fail($sformatf("%s sent a head inside a packet of class %0d", here[e], c));
    end
    if (!cz_sock_kind_known(cz_sock_class_e'(c), hdr.kind)) begin
      fail($sformatf("%s sent class %0d kind %0d", here[e], c, hdr.kind));
    end
    data_flits = cz_sock_data_flits(cz_sock_class_e'(c), hdr.kind, hdr.dirty);
    if (flit.tail != (data_flits == 0)) begin
      fail($sformatf(
           "%s sent a head of class %0d kind %0d with tail %0d", here[e], c, hdr.kind, flit.tail));
    end
    pkt_open[e][c] = data_flits != 0;
    pkt_left[e][c] = data_flits;
    for (int other = 0; other < SOCK_CREDIT_CLASSES; other++) begin
      if (other != c && pkt_open[e][other]) cover_hit("link_classes_interleaved");
    end
    if (c != SCLASS_RSP) begin
      tb_credits[e][c]--;
      if (tb_credits[e][c] < 0) begin
        fail($sformatf("%s sent a head of class %0d without a credit", here[e], c));
        tb_credits[e][c] = 0;
      end
    end
    if (c == SCLASS_REQ && cz_sock_req_has_line(hdr.kind, hdr.dirty)) begin
      open_lines[e]++;
      if (open_lines[e] > open_lines_peak[e]) open_lines_peak[e] = open_lines[e];
      if (open_lines[e] > LINE_CREDITS) begin
        fail($sformatf("%s has %0d REQ packets with data open", here[e], open_lines[e]));
      end
      if (open_lines[e] == LINE_CREDITS) cover_hit("link_line_credits_used");
    end
  end else begin
    if (!pkt_open[e][c]) begin
      fail($sformatf("%s sent a data flit of class %0d outside a packet", here[e], c));
    end else begin
      pkt_left[e][c]--;
      if (flit.tail != (pkt_left[e][c] == 0)) begin
        fail($sformatf("%s sent a packet of class %0d with a wrong flit count", here[e], c));
      end
      if (pkt_left[e][c] == 0) pkt_open[e][c] = 1'b0;
    end
  end
  if (c == SCLASS_RSP) begin
    rsp_flits_sent[e]++;
    tb_credits[e][c]--;
    if (tb_credits[e][c] < 0) begin
      fail($sformatf("%s sent an RSP flit without a credit", here[e]));
      tb_credits[e][c] = 0;
    end
  end
endtask

// One line per end and cycle for +TRACE=N
task automatic trace_step(input int e);
  string sent;
  string got;
  cz_sock_ctrl_t ctrl;
  sent = "-";
  got  = "-";
  if (out_valid[e]) begin
    ctrl = out_flit[e].payload;
    sent = out_class[e] == SCLASS_CTRL ? $sformatf("CTRL %0d ack %0d", ctrl.kind, ctrl.ack) :
        $sformatf("class %0d head %0d tail %0d", out_class[e], out_flit[e].head, out_flit[e].tail);
  end
  if (in_valid[e]) begin
    ctrl = in_flit[e].payload;
    got = in_class[e] == SCLASS_CTRL ? $sformatf("CTRL %0d ack %0d", ctrl.kind, ctrl.ack) :
        $sformatf("class %0d head %0d tail %0d", in_class[e], in_flit[e].head, in_flit[e].tail);
  end
  $display("trace %0d %s %s sends %s, credits out %b, gets %s, credits in %b", cycle, end_names[e],
           state[e].name(), sent, out_credit[e], got, in_credit[e]);
endtask

// Status outputs and error reports of one end
task automatic status_step(input int e);
  if (req_credits[e] > REQ_CREDITS || snp_credits[e] > SNP_CREDITS || rsp_credits[e] > RSP_FULL) begin
    fail($sformatf(
         "%s shows credits %0d, %0d, %0d, more than the classes have",
         here[e],
         req_credits[e],
         snp_credits[e],
         rsp_credits[e]
         ));
  end
  if (state[e] != LINK_UP && state_prev[e] != LINK_UP && state_run[e] >= 2
      && (req_credits[e] != 0 || snp_credits[e] != 0 || rsp_credits[e] != 0)) begin
    fail($sformatf(
         "%s shows credits %0d, %0d, %0d while %s",
         here[e],
         req_credits[e],
         snp_credits[e],
         rsp_credits[e],
         state[e].name()
         ));
  end
  if (state[e] != LINK_TRAINING && state_prev[e] != LINK_TRAINING && state_run[e] >= 2
      && mismatch[e]) begin
    fail($sformatf("%s shows MISMATCH while %s", here[e], state[e].name()));
  end
  if (err_valid[e]) begin
    if (err[e].code != ERR_LINK || err[e].line != '0 || int'(err[e].msg) > int'(LINKERR_MISMATCH)) begin
      fail($sformatf(
           "%s reported error code %0d, message %0d, line %h",
           here[e],
           err[e].code,
           err[e].msg,
           err[e].line
           ));
    end
    err_reasons[e].push_back(int'(err[e].msg));
    err_cycles[e].push_back(cycle);
    $display("cycle %0d: end %s reports ERR_LINK reason %0d", cycle, end_names[e], err[e].msg);
  end
  if (downs_inc[e]) downs_seen[e]++;
  if (link_err_inc[e]) link_errs_seen[e]++;
endtask

// Deliveries at each end and the far parts that take them
task automatic receive_step();
  int unsigned  result;
  cz_sock_hdr_t hdr;
  link_packet   answer;
  for (int r = 0; r < ENDS; r++) begin
    if (rst_n[r] !== 1'b1) continue;
    if (req_rx_valid[r] === 1'b1) begin
      check_delivery_state(r, "REQ");
      result = board.delivered(r, STREAM_REQ, req_rx_flit[r], cycle);
      last_progress = cycle;
      if (result[0]) begin
        req_trk_free[r].push_back(cycle + longint'(rand_range(1, req_hold_max)));
        if (req_trk_free[r].size() > req_trk_peak[r]) req_trk_peak[r] = req_trk_free[r].size();
        if (req_trk_free[r].size() > REQ_CREDITS) begin
          fail($sformatf("%s got a REQ with all %0d request trackers busy", here[r], REQ_CREDITS));
        end
        if (req_trk_free[r].size() == REQ_CREDITS) cover_hit("link_req_trackers_full");
        if (board.last_head.has_line) begin
          answer = new(next_serial, STREAM_RSPA, answer_kind(board.last_head.kind), 1'b0, 1'b1);
          next_serial++;
          answers[r].push_back(answer);
          answer_due[r].push_back(cycle + longint'(rand_range(1, answer_max)));
        end
      end
      if (result[1]) cover_hit($sformatf("link_req_data_%0d", board.last_packet.flits.size() - 1));
    end
    if (snp_rx_valid[r] === 1'b1) begin
      check_delivery_state(r, "SNP");
      result = board.delivered(r, STREAM_SNP, snp_rx_flit[r], cycle);
      last_progress = cycle;
      if (result[0]) begin
        snp_trk_free[r].push_back(cycle + longint'(rand_range(1, snp_hold_max)));
        if (snp_trk_free[r].size() > snp_trk_peak[r]) snp_trk_peak[r] = snp_trk_free[r].size();
        if (snp_trk_free[r].size() > SNP_CREDITS) begin
          fail($sformatf("%s got a SNP with all %0d snoop trackers busy", here[r], SNP_CREDITS));
        end
        if (snp_trk_free[r].size() == SNP_CREDITS) cover_hit("link_snp_trackers_full");
      end
    end

    // RSP kinds 0 to 4 to the proxy home, 5 to 11 to the proxy agent
    if (state[r] == LINK_UP && rsph_held[r]
        && (rsph_rx_valid[r] !== 1'b1 || rsph_rx_flit[r] !== rsph_held_flit[r])) begin
      fail($sformatf("%s dropped or changed a waiting RSP flit to the proxy home", here[r]));
    end
    if (rsph_rx_valid[r] === 1'b1 && rsph_rx_ready[r]) begin
      hdr = rsph_rx_flit[r].payload;
      if (rsph_rx_flit[r].head && hdr.kind > RSP_LAST_HOME_KIND) begin
        fail($sformatf("%s sent RSP kind %0d to the proxy home", here[r], hdr.kind));
      end
      result = board.delivered(r, STREAM_RSPA, rsph_rx_flit[r], cycle);
      last_progress = cycle;
      if (result[1] && board.last_packet.line_answer) line_owed[r]++;
      if (result[1]) cover_hit("link_rsp_home_delivered");
    end
    rsph_held[r] = rsph_rx_valid[r] === 1'b1 && !rsph_rx_ready[r];
    rsph_held_flit[r] = rsph_rx_flit[r];
    if (state[r] == LINK_UP && rspa_held[r]
        && (rspa_rx_valid[r] !== 1'b1 || rspa_rx_flit[r] !== rspa_held_flit[r])) begin
      fail($sformatf("%s dropped or changed a waiting RSP flit to the proxy agent", here[r]));
    end
    if (rspa_rx_valid[r] === 1'b1 && rspa_rx_ready[r]) begin
      hdr = rspa_rx_flit[r].payload;
      if (rspa_rx_flit[r].head && hdr.kind <= RSP_LAST_HOME_KIND) begin
        fail($sformatf("%s sent RSP kind %0d to the proxy agent", here[r], hdr.kind));
      end
      result = board.delivered(r, STREAM_RSPH, rspa_rx_flit[r], cycle);
      last_progress = cycle;
      if (result[1]) cover_hit("link_rsp_agent_delivered");
    end
    rspa_held[r] = rspa_rx_valid[r] === 1'b1 && !rspa_rx_ready[r];
    rspa_held_flit[r] = rspa_rx_flit[r];
  end
endtask

// A push delivery belongs to an UP link, or just after it left UP
task automatic check_delivery_state(input int r, input string what);
  if (state[r] != LINK_UP && cycle - last_up_exit[r] > 4) begin
    fail($sformatf("%s delivered a %s flit while %s", here[r], what, state[r].name()));
  end
endtask

// Trackers free, credits and line credits go back, parts close
task automatic tracker_step();
  bit agent_empty;
  bit home_empty;
  for (int e = 0; e < ENDS; e++) begin
    if (rst_n[e] !== 1'b1) begin
      req_credit_ret[e] <= 1'b0;
      snp_credit_ret[e] <= 1'b0;
      line_credit[e] <= 1'b0;
      rsph_rx_ready[e] <= 1'b0;
      rspa_rx_ready[e] <= 1'b0;
      agent_closed[e] <= 1'b1;
      home_closed[e] <= 1'b1;
      continue;
    end
    if (!hold_req_trk[e]) begin
      for (int i = req_trk_free[e].size() - 1; i >= 0; i--) begin
        if (req_trk_free[e][i] <= cycle) begin
          req_trk_free[e].delete(i);
          req_owed[e]++;
        end
      end
    end
    if (!hold_snp_trk[e]) begin
      for (int i = snp_trk_free[e].size() - 1; i >= 0; i--) begin
        if (snp_trk_free[e][i] <= cycle) begin
          snp_trk_free[e].delete(i);
          snp_owed[e]++;
        end
      end
    end
    req_credit_ret[e] <= req_owed[e] > 0;
    if (req_owed[e] > 0) req_owed[e]--;
    snp_credit_ret[e] <= snp_owed[e] > 0;
    if (snp_owed[e] > 0) snp_owed[e]--;
    line_credit[e] <= line_owed[e] > 0;
    if (line_owed[e] > 0) line_owed[e]--;
    rsph_rx_ready[e] <= chance(rsph_ready_pct[e]);
    rspa_rx_ready[e] <= chance(rspa_ready_pct[e]);
    agent_empty = req_trk_free[e].size() == 0 && req_owed[e] == 0;
    home_empty  = snp_trk_free[e].size() == 0 && snp_owed[e] == 0 && line_owed[e] == 0;
    agent_closed[e] <= state[e] != LINK_UP && agent_empty
        && (state[e] != LINK_CLOSING || closing_cycles[e] >= agent_close_delay[e]);
    home_closed[e] <= state[e] != LINK_UP && home_empty
        && (state[e] != LINK_CLOSING || closing_cycles[e] >= home_close_delay[e]);
  end
endtask

// Transmit streams: a packet's flits back to back, valid held until taken,
// new packets only while the end is UP
task automatic transmit_step();
  for (int e = 0; e < ENDS; e++) begin
    for (int s = 0; s < STREAMS; s++) begin
      if (rst_n[e] !== 1'b1) begin
        current[e][s] = null;
        current_pos[e][s] = 0;
        st_valid[e][s] <= 1'b0;
        continue;
      end
      if (st_valid[e][s] && st_ready[e][s] === 1'b1) begin
        if (current_pos[e][s] == 0) board.sent(e, current[e][s], session_up);
        current_pos[e][s]++;
        if (current_pos[e][s] == current[e][s].flits.size()) begin
          current[e][s] = null;
          current_pos[e][s] = 0;
        end
      end
      if (current[e][s] == null && state[e] == LINK_UP && rst_req[e]) begin
        if (s == STREAM_RSPA && answers[e].size() > 0 && answer_due[e][0] <= cycle
            && !hold_answers[e]) begin
          current[e][s] = answers[e].pop_front();
          void'(answer_due[e].pop_front());
        end else if (gen_left[e][s] > 0 && (gen_back_to_back[e][s] || !chance(gap_pct))) begin
          current[e][s] = make_packet(e, s);
          gen_left[e][s]--;
        end
      end
      st_valid[e][s] <= current[e][s] != null;
      st_flit[e][s] <= current[e][s] != null ? current[e][s].flits[current_pos[e][s]] : rand_flit();
    end
  end
endtask

// The PHY, and a flit in the first cycle after a reset
task automatic phy_step();
  phy_beat_t beat;
  for (int e = 0; e < ENDS; e++) begin
    beat.valid  = out_valid[e] === 1'b1 && rst_n[e] === 1'b1;
    beat.sclass = out_class[e];
    beat.flit   = out_flit[e];
    beat.credit = rst_n[e] === 1'b1 && !$isunknown(out_credit[e]) ? out_credit[e] : 3'b000;
    phy[e].push(beat, cycle);
  end
  for (int e = 0; e < ENDS; e++) begin
    if (rst_req[e] && !rst_n[e] && first_cycle_flit[e]) begin
      beat = first_cycle_beat(e);
      cover_hit("link_first_cycle_flit");
    end else begin
      beat = phy[1-e].pop(cycle + 1);
    end
    in_valid[e] <= beat.valid;
    in_class[e] <= beat.sclass;
    in_flit[e] <= beat.flit;
    in_credit[e] <= beat.credit;
    rst_n[e] <= rst_req[e];
  end
endtask

// A flit from the other end that has not seen the reset yet, with credits
// of every class. Half of them are good LinkInits with ack set.
function automatic phy_beat_t first_cycle_beat(input int e);
  phy_beat_t   beat;
  link_packet  packet;
  int unsigned pick;
  pick = rand_range(0, 5);
  beat.valid = 1'b1;
  beat.credit = 3'b111;
  if (pick >= 3) begin
    beat.sclass = SCLASS_CTRL;
    beat.flit   = ctrl_flit(CTRL_INIT, 1'b1, !socket[e], sock_bit[e]);
  end else begin
    packet = new(0, pick, random_kind(pick), 1'b0, 1'b0);
    beat.sclass = packet.sclass;
    beat.flit = packet.flits[0];
  end
  return beat;
endfunction

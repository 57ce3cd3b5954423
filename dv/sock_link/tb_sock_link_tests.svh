// Test cases of the link testbench, picked by +TEST

task automatic step(input int unsigned cycles);
  repeat (cycles) @(negedge clk);
endtask

task automatic wait_state(input int e, input cz_link_state_e want, input longint limit,
                          input string what);
  longint start;
  start = cycle;
  while (state[e] != want) begin
    if (cycle - start > limit) begin
      fail($sformatf("%s not %s within %0d cycles (%s)", here[e], want.name(), limit, what));
      return;
    end
    @(negedge clk);
  end
endtask

task automatic wait_left_up(input int e, input longint limit, input string what);
  longint start;
  start = cycle;
  while (state[e] == LINK_UP) begin
    if (cycle - start > limit) begin
      fail($sformatf("%s still UP after %0d cycles (%s)", here[e], limit, what));
      return;
    end
    @(negedge clk);
  end
endtask

task automatic wait_both_up(input longint limit);
  longint start;
  start = cycle;
  while (!(rst_n[0] && rst_n[1] && state[0] == LINK_UP && state[1] == LINK_UP)) begin
    if (cycle - start > limit) begin
      $fatal(1, "TEST FAILED: link not UP at both ends within %0d cycles (A %s, B %s)", limit,
             state[0].name(), state[1].name());
    end
    @(negedge clk);
  end
endtask

function automatic bit credits_full(input int e);
  return req_credits[e] == REQ_CREDITS && snp_credits[e] == SNP_CREDITS
      && rsp_credits[e] == RSP_FULL;
endfunction

// Every credit back at both ends, as LINK_STATUS shows them
task automatic wait_full_credits(input longint limit, input string what);
  longint start;
  start = cycle;
  while (!(credits_full(
      0
  ) && credits_full(
      1
  ))) begin
    if (cycle - start > limit) begin
      for (int e = 0; e < ENDS; e++) begin
        fail($sformatf(
             "%s: end %s shows credits %0d, %0d, %0d after %0d cycles, expected %0d, %0d, %0d",
             what,
             end_names[e],
             req_credits[e],
             snp_credits[e],
             rsp_credits[e],
             limit,
             REQ_CREDITS,
             SNP_CREDITS,
             RSP_FULL
             ));
      end
      return;
    end
    @(negedge clk);
  end
  step(20);
  for (int e = 0; e < ENDS; e++) begin
    if (!credits_full(e)) begin
      fail($sformatf(
           "%s: end %s credits moved to %0d, %0d, %0d on an idle link",
           what,
           end_names[e],
           req_credits[e],
           snp_credits[e],
           rsp_credits[e]
           ));
    end
    for (int c = 0; c < SOCK_CREDIT_CLASSES; c++) begin
      if (tb_credits[e][c] != int'(full_credits(c, LINK_DELAY))) begin
        fail($sformatf(
             "%s: end %s received %0d credits of class %0d, expected %0d",
             what,
             end_names[e],
             tb_credits[e][c],
             c,
             full_credits(
                 c, LINK_DELAY
             )
             ));
      end
    end
  end
  $display("cycle %0d: %s, credits %0d/%0d/%0d at A and %0d/%0d/%0d at B", cycle, what,
           req_credits[0], snp_credits[0], rsp_credits[0], req_credits[1], snp_credits[1],
           rsp_credits[1]);
  cover_hit("link_idle_credits_full");
endtask

// Both ends out of reset, enabled, UP and holding every credit
task automatic bring_up(input int unsigned stagger);
  rst_req[0] = 1'b0;
  rst_req[1] = 1'b0;
  step(RESET_CYCLES);
  rst_req[0] = 1'b1;
  rst_req[1] = 1'b1;
  step(3);
  enable[0] = 1'b1;
  step(stagger);
  enable[1] = 1'b1;
  wait_both_up(400);
  wait_full_credits(400, "after link-up");
endtask

// Reset of one end. LINK_CTRL.ENABLE resets with the socket, so it is low
// in the first cycle after the reset and comes back a few cycles later,
// unless +ENABLE_IN_RESET holds it high throughout.
task automatic reset_end(input int e, input int unsigned cycles);
  logic was_enabled;
  was_enabled = enable[e];
  rst_req[e]  = 1'b0;
  if (!enable_in_reset) enable[e] = 1'b0;
  step(cycles);
  rst_req[e] = 1'b1;
  step(2);
  if (!enable_in_reset) begin
    step(rand_range(0, 3));
    enable[e] = was_enabled;
  end
endtask

task automatic traffic(input int unsigned packets);
  for (int e = 0; e < ENDS; e++) begin
    for (int s = 0; s < STREAMS; s++) gen_left[e][s] = packets;
  end
endtask

function automatic bit traffic_done();
  for (int e = 0; e < ENDS; e++) begin
    for (int s = 0; s < STREAMS; s++) begin
      if (gen_left[e][s] != 0 || current[e][s] != null) return 1'b0;
    end
    if (answers[e].size() != 0 || req_trk_free[e].size() != 0 || snp_trk_free[e].size() != 0
        || req_owed[e] != 0 || snp_owed[e] != 0 || line_owed[e] != 0) begin
      return 1'b0;
    end
  end
  return board.owed() == 0;
endfunction

// Everything offered is delivered, every tracker is free and every credit is back
task automatic drain(input string what);
  while (!traffic_done()) @(negedge clk);
  wait_full_credits(2000, what);
endtask

task automatic expect_down(input int e, input cz_link_err_e reason, input bit counted);
  expect_reasons[e].push_back(int'(reason));
  expect_downs[e]++;
  if (counted) expect_link_errs[e]++;
endtask

task automatic expect_mismatch(input int e);
  expect_reasons[e].push_back(int'(LINKERR_MISMATCH));
  expect_link_errs[e]++;
endtask

task automatic inject(input int from, input cz_sock_class_e sclass, input cz_flit_t flit);
  phy_beat_t beat;
  beat.valid  = 1'b1;
  beat.sclass = sclass;
  beat.flit   = flit;
  beat.credit = 3'b000;
  phy[from].inject(beat, cycle);
endtask

// A packet of the corruptor, from end A towards end B, that B may deliver
task automatic inject_packet(input link_packet packet, input bit must_arrive);
  board.sent(0, packet, !must_arrive ? 1'b0 : session_up);
  foreach (packet.flits[i]) inject(0, packet.sclass, packet.flits[i]);
endtask

task automatic hold_phy(input bit on);
  for (int e = 0; e < ENDS; e++) phy[e].hold_pct = on ? hold_pct : 0;
endtask

task automatic run_test();
  $display("link test %s, LINK_DELAY %0d, PHY delay %0d, RSP credits %0d", test_name, LINK_DELAY,
           LINK_DELAY + phy_extra, RSP_FULL);
  case (test_name)
    "random": test_random();
    "up_timing": test_up_timing();
    "rsp_rate": test_rsp_rate();
    "class_block": test_class_block();
    "timeout": test_timeout();
    "restart": test_restart();
    "enable_off": test_enable_off();
    "rule_credit", "rule_credit_rsp", "rule_data", "rule_kind", "rule_kind_rsp", "rule_kind_ctrl",
        "rule_count":
    test_rule();
    "mismatch": test_mismatch();
    "drop": test_drop();
    "train_abort": test_train_abort(1);
    "train_abort_twice": test_train_abort(2);
    "cut": test_cut();
    "credit_hold": test_credit_hold();
    default: $fatal(1, "TEST FAILED: no test %s", test_name);
  endcase
  finish_test();
endtask

// Random traffic on every stream of both ends until all is delivered
task automatic test_random();
  bring_up(rand_range(0, 20));
  traffic(num_packets);
  drain("after random traffic");
endtask

// The link-up example of the specification, counted from A's first LinkInit
task automatic test_up_timing();
  longint start;
  hold_phy(1'b0);
  rst_req[0] = 1'b0;
  rst_req[1] = 1'b0;
  step(RESET_CYCLES);
  rst_req[0] = 1'b1;
  rst_req[1] = 1'b1;
  step(3);
  enable[0] = 1'b1;
  step(3);
  enable[1] = 1'b1;
  wait_both_up(200);
  wait_full_credits(400, "after link-up");
  // Cycles count from A's first LinkInit on its transmit port, one cycle
  // after the specification's cycle 0, so figures read at a port are one
  // less than the specification's
  start = first_init_cycle[0];
  $display("link-up at LINK_DELAY %0d, cycles from A's first LinkInit:", LINK_DELAY);
  $display("  B first LinkInit %0d, B LinkInit with ack %0d, A LinkInit with ack %0d",
           first_init_cycle[1] - start, first_ack_cycle[1] - start, first_ack_cycle[0] - start);
  $display("  STATE reads UP at A in %0d and at B in %0d", first_up_cycle[0] - start,
           first_up_cycle[1] - start);
  $display("  first credit leaves A in %0d and reaches B in %0d", first_credit_out[0] - start,
           first_credit_in[1] - start);
  if (first_init_ack[0] || first_init_ack[1]) fail("a first LinkInit had ack set");
  if (LINK_DELAY + phy_extra != 8) begin
    fail($sformatf("the link-up example needs a PHY delay of 8, not %0d", LINK_DELAY + phy_extra));
    return;
  end
  check_figure("B's first LinkInit", first_init_cycle[1] - start, 3);
  check_figure("B's LinkInit with ack", first_ack_cycle[1] - start, 10);
  check_figure("A's LinkInit with ack", first_ack_cycle[0] - start, 13);
  check_figure("UP at A", first_up_cycle[0] - start, 20);
  check_figure("UP at B", first_up_cycle[1] - start, 23);
  check_figure("A's first credit out", first_credit_out[0] - start, 21);
  check_figure("A's first credit at B", first_credit_in[1] - start, 29);
  if (error_count == 0) cover_hit("link_up_example_exact");
endtask

task automatic check_figure(input string what, input longint seen, input longint want);
  if (seen != want) begin
    fail($sformatf("%s in cycle %0d, the specification gives %0d", what, seen, want));
  end
endtask

// RSP alone, once every credit is back: one flit every cycle
task automatic test_rsp_rate();
  longint window;
  longint sent_start;
  longint got_start;
  longint sent;
  longint got;
  window = 2000;
  hold_phy(1'b0);
  bring_up(0);
  rsph_ready_pct[1] = 100;
  gen_back_to_back[0][STREAM_RSPA] = 1'b1;
  gen_left[0][STREAM_RSPA] = 3000;
  step(200);
  sent_start = rsp_flits_sent[0];
  got_start  = board.delivered_flits[0][STREAM_RSPA];
  step(window);
  sent = rsp_flits_sent[0] - sent_start;
  got  = board.delivered_flits[0][STREAM_RSPA] - got_start;
  $display(
      "RSP rate at LINK_DELAY %0d: %0d flits sent and %0d delivered in %0d cycles, %0.3f flits per cycle",
      LINK_DELAY, sent, got, window, real'(sent) / real'(window));
  if (sent != window) begin
    fail($sformatf("RSP alone carried %0d flits in %0d cycles, not one every cycle", sent, window));
  end else begin
    cover_hit("link_rsp_full_rate");
  end
  gen_left[0][STREAM_RSPA] = 0;
  drain("after the RSP stream");
endtask

// Packets delivered on the other streams of A while one class of A waits
task automatic others_flow(input int blocked, input string what);
  int unsigned start_count[STREAMS];
  longint start;
  bit done;
  for (int s = 0; s < STREAMS; s++) begin
    start_count[s] = board.delivered_packets[0][s];
    if (s != blocked && !(blocked == STREAM_RSPH && s == STREAM_RSPA)) gen_left[0][s] = 40;
  end
  start = cycle;
  done  = 1'b0;
  while (!done && cycle - start < 4000) begin
    @(negedge clk);
    done = 1'b1;
    for (int s = 0; s < STREAMS; s++) begin
      if (s != blocked && !(blocked == STREAM_RSPH && s == STREAM_RSPA)
          && board.delivered_packets[0][s] - start_count[s] < 40) begin
        done = 1'b0;
      end
    end
  end
  for (int s = 0; s < STREAMS; s++) begin
    if (s != blocked && !(blocked == STREAM_RSPH && s == STREAM_RSPA)) begin
      if (board.delivered_packets[0][s] - start_count[s] < 40) begin
        fail($sformatf(
             "%s: only %0d of 40 %s packets delivered while it waited",
             what,
             board.delivered_packets[0][s] - start_count[s],
             stream_names[s]
             ));
      end
    end
  end
  if (st_valid[0][blocked] !== 1'b1 && !(blocked == STREAM_REQ && req_mode[0] == REQ_DATA)) begin
    fail($sformatf("%s: the blocked stream no longer waits", what));
  end else begin
    cover_hit($sformatf("link_others_flow_%s", what));
  end
endtask

// Each class in turn has no credit while the others carry traffic
task automatic test_class_block();
  longint start;
  bring_up(0);

  // REQ trackers of B all held
  hold_req_trk[1] = 1'b1;
  req_mode[0] = REQ_PLAIN;
  gen_left[0][STREAM_REQ] = REQ_CREDITS + 8;
  start = cycle;
  while (!(req_credits[0] == 0 && st_valid[0][STREAM_REQ] === 1'b1) && cycle - start < 3000)
    step(1);
  if (req_credits[0] != 0) fail("A's REQ credits never ran out");
  others_flow(STREAM_REQ, "req");
  if (board.delivered_packets[0][STREAM_REQ] > REQ_CREDITS) fail("more REQ packets than credits");
  hold_req_trk[1] = 1'b0;
  drain("after REQ was blocked");

  // Snoop trackers of B all held
  hold_snp_trk[1] = 1'b1;
  req_mode[0] = REQ_ANY;
  gen_left[0][STREAM_SNP] = SNP_CREDITS + 4;
  start = cycle;
  while (!(snp_credits[0] == 0 && st_valid[0][STREAM_SNP] === 1'b1) && cycle - start < 3000)
    step(1);
  if (snp_credits[0] != 0) fail("A's SNP credits never ran out");
  others_flow(STREAM_SNP, "snp");
  hold_snp_trk[1] = 1'b0;
  drain("after SNP was blocked");

  // RSP consumers of B take nothing
  rsph_ready_pct[1] = 0;
  rspa_ready_pct[1] = 0;
  gen_left[0][STREAM_RSPH] = 40;
  gen_left[0][STREAM_RSPA] = 40;
  start = cycle;
  while (!(rsp_credits[0] == 0 && st_valid[0][STREAM_RSPH] === 1'b1) && cycle - start < 3000)
    step(1);
  if (rsp_credits[0] != 0) fail("A's RSP credits never ran out");
  others_flow(STREAM_RSPH, "rsp");
  rsph_ready_pct[1] = ready_pct;
  rspa_ready_pct[1] = ready_pct;
  drain("after RSP was blocked");

  // Answers of B held, so A's line credits run out
  hold_answers[1] = 1'b1;
  req_mode[0] = REQ_DATA;
  gen_left[0][STREAM_REQ] = LINE_CREDITS + 4;
  start = cycle;
  while (!(open_lines[0] == LINE_CREDITS && st_valid[0][STREAM_REQ] === 1'b1) && cycle - start < 3000) begin
    step(1);
  end
  if (open_lines[0] != LINE_CREDITS) fail("A's line credits never ran out");
  step(200);
  if (open_lines[0] > LINE_CREDITS) fail("more REQ packets with data than line credits");
  others_flow(STREAM_REQ, "line");
  hold_answers[1] = 1'b0;
  req_mode[0] = REQ_ANY;
  drain("after the line credits were held");
endtask

// End B held in reset in traffic until A times out, then both train again
task automatic test_timeout();
  longint last_rx;
  longint left;
  bring_up(0);
  traffic(num_packets);
  step(300);
  hold_phy(1'b0);
  step(PHY_HOLD_MAX + 2);
  rst_req[1] = 1'b0;
  if (!enable_in_reset) enable[1] = 1'b0;
  expect_down(0, LINKERR_TIMEOUT, 1'b0);
  wait_left_up(0, 200, "B in reset");
  left = cycle;
  last_rx = last_rx_cycle[0];
  $display("cycle %0d: A left UP %0d cycles after the last beat it received", left, left - last_rx);
  check_figure("A leaving UP after its last beat", left - last_rx, 66);
  cover_hit("link_down_timeout");
  if (cycle - left < 150) step(150 - (cycle - left));
  rst_req[1] = 1'b1;
  step(2 + rand_range(0, 3));
  enable[1] = 1'b1;
  hold_phy(1'b1);
  wait_both_up(2000);
  drain("after B's reset");
endtask

// Short resets of one end at a time in traffic: the other end goes down on
// the restarted end's LinkInit with ack clear
task automatic test_restart();
  int e;
  for (int i = 0; i < int'(num_resets); i++) begin
    if (i == 0) begin
      bring_up(0);
      traffic(num_packets);
    end
    e = i % 2;
    step(rand_range(100, 300));
    hold_phy(1'b0);
    step(PHY_HOLD_MAX + 2);
    wait_both_up(100);
    reset_end(e, rand_range(RESET_CYCLES, 16));
    expect_down(1 - e, LINKERR_RESTART, 1'b0);
    wait_left_up(1 - e, 200, "other end restarted");
    cover_hit("link_down_restart");
    hold_phy(1'b1);
    wait_both_up(3000);
    $display("cycle %0d: reset %0d of end %s done, UP again", cycle, i + 1, end_names[e]);
  end
  drain("after the resets");
  if (num_resets > 0) cover_hit("link_reset_in_traffic");
endtask

// LINK_CTRL.ENABLE = 0 at A in traffic, with slow closing at both ends
task automatic test_enable_off();
  bring_up(0);
  traffic(num_packets);
  agent_close_delay[0] = 200;
  home_close_delay[0]  = 80;
  agent_close_delay[1] = 60;
  home_close_delay[1]  = 250;
  step(400);
  enable[0] = 1'b0;
  expect_down(1, LINKERR_DOWN, 1'b0);
  wait_left_up(0, 20, "ENABLE = 0");
  wait_left_up(1, 100, "LinkDown from A");
  cover_hit("link_down_linkdown");
  wait_state(0, LINK_DOWN, 1000, "A closing");
  wait_state(1, LINK_TRAINING, 1000, "B closing");
  if (closing_longest[0] < 200 || closing_longest[1] < 250) begin
    fail($sformatf(
         "CLOSING lasted %0d cycles at A and %0d at B, shorter than the closing parts",
         closing_longest[0],
         closing_longest[1]
         ));
  end
  $display("cycle %0d: CLOSING lasted %0d cycles at A and %0d at B", cycle, closing_longest[0],
           closing_longest[1]);
  step(300);
  if (state[0] != LINK_DOWN || state[1] != LINK_TRAINING) begin
    fail($sformatf("with ENABLE = 0 at A, A is %s and B %s", state[0].name(), state[1].name()));
  end
  enable[0] = 1'b1;
  wait_both_up(1000);
  drain("after ENABLE came back");
endtask

// The corruptor breaks a rule of the link from A towards B
task automatic test_rule();
  link_packet packet;
  cz_flit_t flit;
  int unsigned snp_start;
  bring_up(0);
  traffic(40);
  drain("before the violation");
  hold_phy(1'b0);
  step(PHY_HOLD_MAX + 2);
  expect_down(1, LINKERR_RULE, 1'b1);
  expect_down(0, LINKERR_DOWN, 1'b0);
  snp_start = board.delivered_packets[0][STREAM_SNP];
  case (test_name)
    "rule_credit": begin
      hold_snp_trk[1] = 1'b1;
      for (int i = 0; i < SNP_CREDITS; i++) begin
        packet = new(next_serial, STREAM_SNP, random_kind(STREAM_SNP), 1'b0, 1'b0);
        next_serial++;
        inject_packet(packet, 1'b1);
      end
      still_up(1, "SNP heads within its credits");
      packet = new(next_serial, STREAM_SNP, random_kind(STREAM_SNP), 1'b0, 1'b0);
      next_serial++;
      inject_packet(packet, 1'b0);
    end
    "rule_credit_rsp": begin
      rsph_ready_pct[1] = 0;
      rspa_ready_pct[1] = 0;
      for (int i = 0; i < RSP_FULL; i++) begin
        packet = new(next_serial, STREAM_RSPH, RSP_INVACK, 1'b0, 1'b0);
        next_serial++;
        inject_packet(packet, 1'b1);
      end
      still_up(1, "RSP flits within its credits");
      packet = new(next_serial, STREAM_RSPH, RSP_NOCOPY, 1'b0, 1'b0);
      next_serial++;
      inject_packet(packet, 1'b0);
    end
    "rule_kind_rsp": begin
      packet = new(next_serial, STREAM_RSPH, RSP_INVACK, 1'b0, 1'b0);
      next_serial++;
      flit = packet.flits[0];
      flit.payload[SKIND_W-1:0] = SKIND_W'(rand_range(RSP_UNBLOCK + 1, 15));
      inject(0, SCLASS_RSP, flit);
    end
    "rule_data": begin
      flit = rand_flit();
      flit.head = 1'b0;
      flit.tail = 1'b1;
      inject(0, SCLASS_REQ, flit);
    end
    "rule_kind": begin
      packet = new(next_serial, STREAM_REQ, REQ_GETS, 1'b0, 1'b0);
      next_serial++;
      flit = packet.flits[0];
      flit.payload[SKIND_W-1:0] = SKIND_W'(rand_range(REQ_DOWNGRADE + 1, 15));
      inject(0, SCLASS_REQ, flit);
    end
    "rule_kind_ctrl": begin
      flit = ctrl_flit(CTRL_IDLE, 1'b0, 1'b0, 6'd0);
      flit.payload[SKIND_W-1:0] = SKIND_W'(rand_range(CTRL_DOWN + 1, 15));
      inject(0, SCLASS_CTRL, flit);
    end
    default: begin
      packet = new(next_serial, STREAM_REQ, REQ_WRITELINE, 1'b0, 1'b0);
      next_serial++;
      packet.flits = packet.flits[0:2];
      packet.flits[2].tail = 1'b1;
      inject_packet(packet, 1'b0);
    end
  endcase
  wait_left_up(1, 200, "rule violation");
  hold_snp_trk[1]   = 1'b0;
  rsph_ready_pct[1] = ready_pct;
  rspa_ready_pct[1] = ready_pct;
  if (test_name == "rule_credit" && board.delivered_packets[0][STREAM_SNP] - snp_start != SNP_CREDITS) begin
    fail($sformatf(
         "B took %0d SNP heads before the one without credit, not %0d",
         board.delivered_packets[0][STREAM_SNP] - snp_start,
         SNP_CREDITS
         ));
  end
  wait_left_up(0, 100, "LinkDown from B");
  cover_hit($sformatf("link_down_%s", test_name));
  hold_phy(1'b1);
  wait_both_up(2000);
  traffic(40);
  drain("after the violation");
endtask

// The corruptor's flits so far have reached B, which must still be UP
task automatic still_up(input int e, input string what);
  step(LINK_DELAY + phy_extra + 10);
  if (state[e] != LINK_UP) begin
    fail($sformatf("end %s left UP on %s", end_names[e], what));
  end
endtask

// LinkInits that do not match: another SOCK_BIT, then the same socket number
task automatic test_mismatch();
  rst_req[0]  = 1'b0;
  rst_req[1]  = 1'b0;
  sock_bit[0] = 6'd47;
  sock_bit[1] = 6'd40;
  step(RESET_CYCLES);
  rst_req[0] = 1'b1;
  rst_req[1] = 1'b1;
  step(3);
  enable[0] = 1'b1;
  enable[1] = 1'b1;
  for (int e = 0; e < ENDS; e++) expect_mismatch(e);
  mismatch_phase("another SOCK_BIT");
  cover_hit("link_mismatch_sock_bit");

  // B strapped as socket 0, which takes a reset
  enable[0] = 1'b0;
  enable[1] = 1'b0;
  phy_quiet();
  rst_req[1] = 1'b0;
  step(RESET_CYCLES);
  socket[1]   = 1'b0;
  sock_bit[1] = 6'd47;
  rst_req[1]  = 1'b1;
  step(3);
  enable[0] = 1'b1;
  enable[1] = 1'b1;
  for (int e = 0; e < ENDS; e++) expect_mismatch(e);
  mismatch_phase("the same socket number");
  cover_hit("link_mismatch_socket");

  // Strapped right, the link comes up
  enable[0] = 1'b0;
  enable[1] = 1'b0;
  phy_quiet();
  rst_req[1] = 1'b0;
  step(RESET_CYCLES);
  socket[1]  = 1'b1;
  rst_req[1] = 1'b1;
  step(3);
  enable[0] = 1'b1;
  enable[1] = 1'b1;
  wait_both_up(400);
  wait_full_credits(400, "after the straps were set right");
  traffic(40);
  drain("after link-up");
endtask

// The LinkInits of one phase must not reach the next one, which would
// rightly count them as mismatches
task automatic phy_quiet();
  step(10);
  while (phy[0].beats.size() != 0 || phy[1].beats.size() != 0) step(1);
  step(2);
endtask

task automatic mismatch_phase(input string what);
  int unsigned errs[ENDS];
  int unsigned counted[ENDS];
  for (int e = 0; e < ENDS; e++) begin
    errs[e] = err_reasons[e].size();
    counted[e] = link_errs_seen[e];
  end
  step(300);
  for (int e = 0; e < ENDS; e++) begin
    if (state[e] != LINK_TRAINING) begin
      fail($sformatf("%s: end %s is %s, not TRAINING", what, end_names[e], state[e].name()));
    end
    if (!mismatch[e]) fail($sformatf("%s: end %s does not show MISMATCH", what, end_names[e]));
    if (err_reasons[e].size() - errs[e] != 1) begin
      fail($sformatf(
           "%s: end %s reported %0d errors in one training, not one",
           what,
           end_names[e],
           err_reasons[e].size() - errs[e]
           ));
    end
    if (link_errs_seen[e] - counted[e] != 1) begin
      fail($sformatf(
           "%s: end %s counted %0d link errors in one training, not one",
           what,
           end_names[e],
           link_errs_seen[e] - counted[e]
           ));
    end
    if (first_ack_cycle[e] >= 0)
      fail($sformatf("%s: end %s sent LinkInit with ack", what, end_names[e]));
  end
  $display("cycle %0d: %s, %0d and %0d LinkInits sent, MISMATCH at both ends", cycle, what,
           inits_sent[0], inits_sent[1]);
endtask

// B leaves TRAINING after its first LinkInit and before A's reaches it, so
// A answers B's LinkInit and sets its ack from then on. With two aborts the
// second training starts on A's LinkInit with ack clear that is still on
// its way after the first. Enabled again, B must train and the link come up.
task automatic test_train_abort(input int unsigned aborts);
  longint start;
  hold_phy(1'b0);
  rst_req[0] = 1'b0;
  rst_req[1] = 1'b0;
  step(RESET_CYCLES);
  rst_req[0] = 1'b1;
  rst_req[1] = 1'b1;
  step(3);
  enable[0] = 1'b1;
  step(3);
  enable[1] = 1'b1;
  for (int unsigned i = 1; i <= aborts; i++) begin
    start = cycle;
    while (inits_sent[1] < i && cycle - start < 50) step(1);
    enable[1] = 1'b0;
    if (first_good_init[1] >= 0) fail("B got A's LinkInit before it left TRAINING");
    if (i < aborts) begin
      step(1);
      wait_state(1, LINK_DOWN, 10, "B disabled");
      enable[1] = 1'b1;
    end
  end
  start = cycle;
  while (first_ack_cycle[0] < 0 && cycle - start < 100) step(1);
  if (first_ack_cycle[0] < 0) fail("A never answered B's LinkInit");
  step(40);
  $display("cycle %0d: B enabled again, A is %s with ack set", cycle, state[0].name());
  enable[1] = 1'b1;
  hold_phy(1'b1);
  wait_both_up(2000);
  wait_full_credits(400, "after the aborted training");
  traffic(40);
  drain("after the aborted training");
  cover_hit("link_training_aborted");
endtask

// A cut of the PHY in traffic loses both LinkDowns of the time-outs and the
// repeated ones after them. Once the PHY is joined, the next repeated
// LinkDown brings the far end to train, and the link comes up.
task automatic test_cut();
  longint start;
  longint bound;
  bring_up(0);
  traffic(num_packets);
  step(300);
  hold_phy(1'b0);
  step(PHY_HOLD_MAX + 2);
  wait_both_up(100);
  for (int e = 0; e < ENDS; e++) begin
    phy[e].cut = 1'b1;
    expect_down(e, LINKERR_TIMEOUT, 1'b0);
  end
  wait_left_up(0, 200, "PHY cut");
  wait_left_up(1, 200, "PHY cut");
  wait_state(0, LINK_DOWN, 2000, "A closing");
  wait_state(1, LINK_DOWN, 2000, "B closing");
  step(300);
  for (int e = 0; e < ENDS; e++) begin
    if (phy[e].lost_downs < 2) begin
      fail($sformatf(
           "the cut lost %0d LinkDowns of end %s, expected the time-out's and a repeated one",
           phy[e].lost_downs,
           end_names[e]
           ));
    end
    if (state[e] != LINK_DOWN) fail($sformatf("end %s is %s in the cut", end_names[e], state[e].name()));
  end
  $display("cycle %0d: the cut lost %0d and %0d beats, %0d and %0d of them LinkDowns", cycle,
           phy[0].lost_beats, phy[1].lost_beats, phy[0].lost_downs, phy[1].lost_downs);
  phy[0].cut = 1'b0;
  phy[1].cut = 1'b0;

  // The next LinkDown leaves within 64 cycles and reaches the far end, whose
  // LinkInit reaches this end, and one link-up follows. A LinkDown still on
  // its way may restart one training.
  start = cycle;
  bound = 64 + 8 * (LINK_DELAY + phy_extra + 2) + 40;
  wait_both_up(bound);
  $display("cycle %0d: UP at both ends %0d cycles after the PHY was joined", cycle, cycle - start);
  cover_hit("link_cut_recovered");
  hold_phy(1'b1);
  drain("after the cut");
endtask

// The PHY paces B's direction to one beat every 33 cycles while A sends
// plain requests and B has only credits and LinkIdles to send. Runs of
// credit-only beats leave A without a flit for far longer than 64 cycles,
// and the link must stay UP.
task automatic test_credit_hold();
  int unsigned exits[ENDS];
  bring_up(0);
  hold_phy(1'b0);
  step(PHY_HOLD_MAX + 2);
  for (int e = 0; e < ENDS; e++) exits[e] = up_exits[e];
  req_mode[0] = REQ_PLAIN;
  for (int s = 0; s < STREAMS; s++) gen_left[0][s] = num_packets;
  phy[1].paced = 1'b1;
  step(4000);
  phy[1].paced = 1'b0;
  for (int e = 0; e < ENDS; e++) begin
    if (up_exits[e] != exits[e] || state[e] != LINK_UP) begin
      fail($sformatf("end %s left UP under the paced PHY", end_names[e]));
    end
  end
  $display("cycle %0d: longest run without a flit at A while UP %0d cycles, %0d beats backlog",
           cycle, flit_gap_max[0], phy[1].beats.size());
  if (flit_gap_max[0] <= 64) begin
    fail($sformatf(
         "the paced PHY left A without a flit for at most %0d cycles, no credit-only run was made",
         flit_gap_max[0]
         ));
  end else begin
    cover_hit("link_credit_only_run");
  end
  hold_phy(1'b1);
  drain("after the paced PHY");
  req_mode[0] = REQ_ANY;
endtask

// Flits of every class dropped by an end in DOWN, TRAINING and CLOSING
task automatic test_drop();
  rst_req[0] = 1'b0;
  rst_req[1] = 1'b0;
  step(RESET_CYCLES);
  rst_req[0] = 1'b1;
  rst_req[1] = 1'b1;
  hold_phy(1'b0);
  step(5);
  stray_flits(0, "DOWN");
  stray_flits(1, "DOWN");
  train_ok[1] = 1'b0;
  enable[1]   = 1'b1;
  step(50);
  if (state[1] != LINK_DOWN || inits_sent[1] != 0) begin
    fail($sformatf(
         "end B is %s with %0d LinkInits sent while training is not allowed",
         state[1].name(),
         inits_sent[1]
         ));
  end
  train_ok[1] = 1'b1;
  wait_state(1, LINK_TRAINING, 20, "enabled");
  stray_flits(0, "TRAINING");
  step(100);
  enable[0] = 1'b1;
  wait_both_up(400);
  wait_full_credits(400, "after flits were dropped");

  // B disabled, A closing slowly
  traffic(40);
  step(100);
  agent_close_delay[0] = 300;
  enable[1] = 1'b0;
  expect_down(0, LINKERR_DOWN, 1'b0);
  wait_state(0, LINK_CLOSING, 200, "LinkDown from B");
  step(2 * LINK_DELAY + 20);
  stray_flits(1, "CLOSING");
  wait_state(0, LINK_TRAINING, 2000, "A closing");
  enable[1] = 1'b1;
  hold_phy(1'b1);
  wait_both_up(1000);
  drain("after flits were dropped in CLOSING");
  cover_hit("link_drop_not_up");
endtask

// Flits of every class from one end to the other, outside a session
task automatic stray_flits(input int from, input string what);
  link_packet packet;
  for (int s = 0; s < STREAMS; s++) begin
    packet = new(next_serial, s, random_kind(s), 1'b1, 1'b0);
    next_serial++;
    foreach (packet.flits[i]) inject(from, packet.sclass, packet.flits[i]);
  end
  packet = new(next_serial, STREAM_REQ, REQ_PUTM, 1'b1, 1'b0);
  next_serial++;
  foreach (packet.flits[i]) inject(from, packet.sclass, packet.flits[i]);
  inject(from, SCLASS_CTRL, ctrl_flit(CTRL_IDLE, 1'b0, 1'b0, 6'd0));
  inject(from, SCLASS_CTRL, ctrl_flit(CTRL_DOWN, 1'b0, 1'b0, 6'd0));
  step(LINK_DELAY + 20);
  $display("cycle %0d: flits of every class sent to end %s while %s", cycle, end_names[1-from],
           what);
endtask

function automatic bit same_reasons(input int unsigned seen[$], input int unsigned want[$]);
  if (seen.size() != want.size()) return 1'b0;
  foreach (seen[i]) if (seen[i] != want[i]) return 1'b0;
  return 1'b1;
endfunction

function automatic string reason_list(input int unsigned reasons[$]);
  string text;
  text = "(";
  foreach (reasons[i]) text = {text, i > 0 ? " " : "", $sformatf("%0d", reasons[i])};
  return {text, ")"};
endfunction

// Checks at the end of every test, then the verdict
task automatic finish_test();
  step(10);
  for (int e = 0; e < ENDS; e++) begin
    if (!same_reasons(err_reasons[e], expect_reasons[e])) begin
      fail($sformatf(
           "end %s reported ERR_LINK reasons %s, expected %s",
           end_names[e],
           reason_list(
               err_reasons[e]
           ),
           reason_list(
               expect_reasons[e]
           )
           ));
    end
    if (downs_seen[e] != expect_downs[e]) begin
      fail($sformatf(
           "end %s counted %0d downs, expected %0d", end_names[e], downs_seen[e], expect_downs[e]));
    end
    if (link_errs_seen[e] != expect_link_errs[e]) begin
      fail($sformatf(
           "end %s counted %0d link errors, expected %0d",
           end_names[e],
           link_errs_seen[e],
           expect_link_errs[e]
           ));
    end
    if (downs_sent[e] != up_exits[e]) begin
      fail($sformatf(
           "end %s sent %0d LinkDowns and left UP %0d times",
           end_names[e],
           downs_sent[e],
           up_exits[e]
           ));
    end
  end
  for (int e = 0; e < ENDS; e++) begin
    $display("end %s: %0d LinkInits, %0d LinkIdles, %0d LinkDowns sent and %0d repeated, UP %0d times",
             end_names[e], inits_sent[e], idles_sent[e], downs_sent[e], retries_sent[e],
             up_entries[e]);
    $display("end %s: left TRAINING for DOWN %0d times, STATE up to %0d cycles late",
             end_names[e], training_exits[e], up_lag_max[e]);
    $display("end %s: peaks of %0d request trackers, %0d snoop trackers, %0d REQ packets with data",
             end_names[e], req_trk_peak[e], snp_trk_peak[e], open_lines_peak[e]);
    for (int s = 0; s < STREAMS; s++) begin
      $display("end %s: %s %0d packets taken, %0d delivered", end_names[e], stream_names[s],
               board.sent_packets[e][s], board.delivered_packets[e][s]);
    end
  end
  $display(
      "PHY: %0d and %0d holds, longest backlog %0d; %0d packets lost and %0d cut in link-downs",
      phy[0].holds, phy[1].holds,
      phy[0].longest_backlog > phy[1].longest_backlog ? phy[0].longest_backlog : phy[1].longest_backlog,
      board.lost_packets, board.cut_packets);
  if (phy[0].holds + phy[1].holds > 0) cover_hit("link_phy_hold");
  cover_print();
  if (error_count == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED with %0d errors", error_count);
  end
  $finish;
endtask

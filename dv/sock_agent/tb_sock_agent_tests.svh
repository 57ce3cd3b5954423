// Test sequences of the proxy agent testbench. Included in tb_sock_agent.

task automatic wait_made(input longint unsigned ops);
  while (reqs_made < ops && generating) @(posedge clk);
endtask

function automatic bit drained();
  return far_open() == 0 && home_txn_open() == 0 && snoops_open() == 0 && req_q.size() == 0
      && resp_in_q.size() == 0 && !resp_in_open && rsp_q.size() == 0 && rsp_due_q.size() == 0
      && f_q.size() == 0 && !f_v && !q_open && !r_open && !answer_open;
endfunction

task automatic drain();
  generating = 0;
  snooping   = 0;
  while (!drained()) @(posedge clk);
  repeat (20) @(posedge clk);
endtask

// Link down in traffic: snoops keep coming for a while, then the test waits
// for the proxy agent to close and trains the link again
task automatic do_link_down();
  bit was_snooping;
  @(posedge clk);
  #1 link_down_req = 1;
  repeat (rand_range(20, 150)) @(posedge clk);
  was_snooping = snooping;
  snooping = 0;
  while (closed_since < 3) @(posedge clk);
  repeat (rand_range(1, 30)) @(posedge clk);
  #1 link_up_req = 1;
  @(posedge clk);
  snooping = was_snooping;
endtask

task automatic do_reset();
  @(posedge clk);
  #1 rst_n = 1'b0;
  repeat (rand_range(1, 4)) @(posedge clk);
  cover_reset_in_traffic++;
  release_reset();
endtask

task automatic run_random();
  int unsigned events;
  int unsigned downs;
  int unsigned resets;
  events = num_link_downs + num_resets;
  downs  = 0;
  resets = 0;
  for (int unsigned e = 0; e < events; e++) begin
    wait_made(num_ops * (e + 1) / (events + 1));
    repeat (rand_range(1, 40)) @(posedge clk);
    if (downs < num_link_downs && (resets >= num_resets || e % 2 == 0)) begin
      do_link_down();
      downs++;
    end else begin
      do_reset();
      resets++;
    end
  end
  while (reqs_made < num_ops || snoops_made < num_snoops) @(posedge clk);
  drain();
endtask

// Messages that nothing waits for are reported once each and dropped with
// their flits, and traffic goes on
task automatic run_unexpected();
  pkt_t pkt;
  cz_hdr_t hdr;
  cz_sock_hdr_t link_hdr;
  cz_line_t line;
  int h;
  int unsigned saved_gap;
  num_ops = 200;
  num_snoops = 60;
  run_random();

  // Data and InvAck for free trackers, PutAck beyond the trackers
  for (int unsigned m = 0; m < 3; m++) begin
    line = rand_line();
    hdr = '0;
    hdr.dst = DUT_NODE;
    hdr.src = rand_home();
    hdr.dunit = UNIT_SOCK_AGENT;
    hdr.line = line;
    hdr.msg = m == 0 ? MSG_DATA : m == 1 ? MSG_INVACK : MSG_PUTACK;
    hdr.txn = m == 2 ? TXN_W'(SOCK_AGENT_TRACKERS + 3) : TXN_W'(5 + m);
    hdr.grant = GRANT_S;
    pkt.hdr = cz_payload_t'(hdr);
    pkt.data = rand_data();
    pkt.flits = cz_msg_data_flits(hdr.msg, 1'b0);
    pkt.due = cycle;
    err_expected.push_back('{code: ERR_UNEXPECTED, msg: hdr.msg, line: line});
    resp_in_q.push_back(pkt);
    repeat (40) @(posedge clk);
  end

  // A class F type that the proxy agent never serves
  hdr = '0;
  hdr.dst = DUT_NODE;
  hdr.src = 6'd3;
  hdr.dunit = UNIT_SOCK_AGENT;
  hdr.msg = MSG_MEMREAD;
  hdr.line = rand_line();
  pkt.hdr = cz_payload_t'(hdr);
  pkt.flits = 0;
  pkt.due = cycle;
  err_expected.push_back('{code: ERR_UNEXPECTED, msg: MSG_MEMREAD, line: hdr.line});
  f_q.push_back(pkt);
  repeat (40) @(posedge clk);

  // RemoteUnblock for a tracker that waits for none, and a snoop answer for
  // a slot with no snoop
  link_hdr = '0;
  link_hdr.kind = RSP_UNBLOCK;
  link_hdr.line = rand_line();
  link_hdr.agent_trk = 6'd7;
  pkt.hdr = cz_payload_t'(link_hdr);
  pkt.flits = 0;
  err_expected.push_back('{code: ERR_UNEXPECTED, msg: MSG_UNBLOCK, line: link_hdr.line});
  rsp_q.push_back(pkt);
  repeat (40) @(posedge clk);
  link_hdr = '0;
  link_hdr.kind = RSP_COPYBACK;
  link_hdr.line = rand_line();
  link_hdr.slot = 6'd12;
  pkt.hdr = cz_payload_t'(link_hdr);
  pkt.data = rand_data();
  pkt.flits = 4;
  err_expected.push_back('{code: ERR_UNEXPECTED, msg: MSG_COPYBACK, line: link_hdr.line});
  rsp_q.push_back(pkt);
  repeat (60) @(posedge clk);

  // An answer of a kind that its snoop cannot have, while the real answer
  // is still on its way
  link_lat_max = 400;
  snooping = 0;
  gen_snoop();
  h = -1;
  for (int i = 0; i < MAX_NODES; i++) begin
    if (snoop[i].live && !snoop[i].forwarded) h = i;
  end
  if (h < 0) begin
    fail("no snoop for the answer of a wrong kind");
  end else begin
    while (!snoop[h].forwarded) @(posedge clk);
    link_hdr = '0;
    link_hdr.kind = snoop[h].f.msg == MSG_INV ? RSP_COPYBACK : RSP_INVACK;
    link_hdr.line = snoop[h].f.line;
    link_hdr.slot = cz_node_t'(h);
    pkt.hdr = cz_payload_t'(link_hdr);
    pkt.data = rand_data();
    pkt.flits = cz_sock_data_flits(SCLASS_RSP, link_hdr.kind, 1'b0);
    err_expected.push_back('{code: ERR_UNEXPECTED,
                           msg: link_hdr.kind == RSP_COPYBACK ? MSG_COPYBACK : MSG_INVACK,
                           line: link_hdr.line});
    rsp_q.push_back(pkt);
    repeat (100) @(posedge clk);
  end
  link_lat_max = 30;

  // An unexpected response, F message and RemoteUnblock reach their checks
  // in one cycle, and all three are reported
  saved_gap = gap_pct;
  gap_pct = 0;
  @(posedge clk);
  #1;
  hdr = '0;
  hdr.dst = DUT_NODE;
  hdr.src = rand_home();
  hdr.dunit = UNIT_SOCK_AGENT;
  hdr.msg = MSG_INVACK;
  hdr.txn = TXN_W'(9);
  hdr.line = rand_line();
  pkt.hdr = cz_payload_t'(hdr);
  pkt.flits = 0;
  pkt.due = cycle;
  err_expected.push_back('{code: ERR_UNEXPECTED, msg: MSG_INVACK, line: hdr.line});
  resp_in_q.push_back(pkt);
  hdr.src  = 6'd5;
  hdr.msg  = MSG_MEMWRITE;
  hdr.line = rand_line();
  pkt.hdr  = cz_payload_t'(hdr);
  err_expected.push_back('{code: ERR_UNEXPECTED, msg: MSG_MEMWRITE, line: hdr.line});
  f_q.push_back(pkt);
  @(posedge clk);
  #1;
  link_hdr = '0;
  link_hdr.kind = RSP_UNBLOCK;
  link_hdr.line = rand_line();
  link_hdr.agent_trk = 6'd11;
  pkt.hdr = cz_payload_t'(link_hdr);
  err_expected.push_back('{code: ERR_UNEXPECTED, msg: MSG_UNBLOCK, line: link_hdr.line});
  rsp_q.push_back(pkt);
  repeat (60) @(posedge clk);
  gap_pct = saved_gap;

  // Traffic again
  generating = 1;
  snooping = 1;
  num_ops = reqs_made + 300;
  num_snoops = snoops_made + 80;
  while (reqs_made < num_ops || snoops_made < num_snoops) @(posedge clk);
  drain();
endtask

// Zero-load pipelines: a REQ head in cycle 0 has its request in the Q
// output register in cycle 1, and the last data flit of a Data offered in
// cycle 0 has its RemoteData header offered to the link in cycle 3, with
// the four data flits right behind it
task automatic run_latency();
  int unsigned edge_count;
  int head_edge;
  int q_edge;
  int tail_edge;
  int answer_edge;
  int unsigned answer_flits;
  drain();
  q_ready_pct = 100;
  r_ready_pct = 100;
  rspa_ready_pct = 100;
  gap_pct = 0;
  net_lat_max = 1;
  repeat (2) @(posedge clk);
  #1 gen_request(1'b0, REQ_GETS);
  edge_count = 0;
  head_edge = -1;
  q_edge = -1;
  tail_edge = -1;
  answer_edge = -1;
  answer_flits = 0;
  while (answer_flits < 5 && edge_count < 200) begin
    @(posedge clk);
    edge_count++;
    if (head_edge < 0 && req_rx_valid && req_rx_flit.head) head_edge = edge_count;
    if (head_edge >= 0 && q_edge < 0 && q_valid) q_edge = edge_count;
    if (tail_edge < 0 && r_valid_in && r_flit_in.tail) tail_edge = edge_count;
    if (tail_edge >= 0 && rspa_valid) begin
      if (answer_edge < 0) answer_edge = edge_count;
      if (edge_count != answer_edge + answer_flits) begin
        fail("RemoteData flits of the zero-load answer are not back to back");
      end
      answer_flits++;
    end
  end
  $display(
      "latency: request in the Q output register in cycle %0d, RemoteData header offered in cycle %0d",
      q_edge - head_edge, answer_edge - tail_edge);
  if (head_edge < 0 || q_edge - head_edge != 1) begin
    fail($sformatf("request path took %0d cycles, not 1", q_edge - head_edge));
  end
  if (tail_edge < 0 || answer_edge - tail_edge != 3) begin
    fail($sformatf("response path took %0d cycles, not 3", answer_edge - tail_edge));
  end
  if (answer_flits == 5) cover_latency_measured++;
  drain();

  // Eight answers that wait for the link leave back to back once it takes
  // them, 40 flits in 40 cycles
  rspa_ready_pct = 0;
  for (int unsigned r = 0; r < 8; r++) begin
    @(posedge clk);
    #1 gen_request(1'b0, REQ_GETS);
  end
  while (!all_answers_ready()) @(posedge clk);
  repeat (5) @(posedge clk);
  rspa_ready_pct = 100;
  while (!rspa_valid) @(posedge clk);
  answer_flits = 0;
  while (rspa_valid && answer_flits < 40) begin
    answer_flits++;
    @(posedge clk);
  end
  $display("throughput: %0d RSP flits back to back", answer_flits);
  if (answer_flits != 40) begin
    fail($sformatf("eight waiting answers left in %0d back-to-back flits, not 40", answer_flits));
  end else begin
    cover_rsp_back_to_back++;
  end
  drain();
endtask

// Every request of the far side has its home responses in
function automatic bit all_answers_ready();
  for (int i = 0; i < FAR_TRACKERS; i++) begin
    if (far[i].live && !(far[i].issued && home_txn[far[i].txn].resp_done)) return 0;
  end
  return 1;
endfunction

// Tracker choice. All 48 trackers are taken by reads whose RemoteUnblocks
// are held, a random set of them is freed, and the next requests must take
// the freed trackers lowest first. The model keeps its own table of busy
// trackers and predicts each choice at the REQ head.
task automatic run_lowest_free();
  int unsigned freed[$];
  int unsigned pick;
  int unsigned count;
  pkt_t pkt;
  cz_sock_hdr_t hdr;
  bit chosen;
  drain();
  lowest_check  = 1;
  hold_unblocks = 1;
  for (int i = 0; i < SOCK_AGENT_TRACKERS; i++) tracker_busy[i] = 0;
  for (int unsigned r = 0; r < SOCK_AGENT_TRACKERS; r++) begin
    @(posedge clk);
    #1 gen_request(1'b0, REQ_GETS);
  end
  while (held_unblock_q.size() < SOCK_AGENT_TRACKERS && !timed_out()) @(posedge clk);

  for (int unsigned round = 0; round < 4; round++) begin
    // Free a random set, the highest tracker in one round and the lowest
    // in another
    freed.delete();
    count = rand_range(3, 8);
    if (round == 1) freed.push_back(SOCK_AGENT_TRACKERS - 1);
    if (round == 2) freed.push_back(0);
    while (freed.size() < count) begin
      pick   = $urandom % SOCK_AGENT_TRACKERS;
      chosen = 0;
      foreach (freed[i]) if (freed[i] == pick) chosen = 1;
      if (!chosen) freed.push_back(pick);
    end
    for (int i = held_unblock_q.size() - 1; i >= 0; i--) begin
      hdr = cz_sock_hdr_t'(held_unblock_q[i].hdr);
      foreach (freed[f]) begin
        if (hdr.agent_trk == SOCK_TRK_W'(freed[f])) begin
          pkt = held_unblock_q[i];
          pkt.due = cycle;
          rsp_due_q.push_back(pkt);
          held_unblock_q.delete(i);
        end
      end
    end
    while (!trackers_free(freed) && !timed_out()) @(posedge clk);
    repeat (10) @(posedge clk);

    // As many reads as were freed, back to back, so each takes the lowest
    // tracker left
    for (int unsigned r = 0; r < count; r++) begin
      @(posedge clk);
      #1 gen_request(1'b0, r % 2 == 0 ? REQ_GETM : REQ_READONCE);
    end
    while (held_unblock_q.size() < SOCK_AGENT_TRACKERS && !timed_out()) @(posedge clk);
  end

  // Writes and give-ups free their trackers as their answers leave, so a
  // mixed batch is checked the same way, with half of the reads let go
  for (int i = held_unblock_q.size() - 1; i >= 0; i -= 2) begin
    pkt = held_unblock_q[i];
    pkt.due = cycle;
    rsp_due_q.push_back(pkt);
    held_unblock_q.delete(i);
  end
  while (unblocks_owed() && !timed_out()) @(posedge clk);
  repeat (10) @(posedge clk);
  for (int unsigned r = 0; r < 40; r++) begin
    @(posedge clk);
    #1 gen_request(1'b0);
  end
  repeat (200) @(posedge clk);
  hold_unblocks = 0;
  foreach (held_unblock_q[i]) begin
    pkt = held_unblock_q[i];
    pkt.due = cycle;
    rsp_due_q.push_back(pkt);
  end
  held_unblock_q.delete();
  drain();
  lowest_check = 0;
  // Every predicted choice must have been checked, 48 of them in the first
  // fill and at least 3 in each round
  $display("lowest free: %0d tracker choices predicted, %0d checked", lowest_predicted,
           cover_lowest_free_checked);
  if (cover_lowest_free_checked != lowest_predicted
      || lowest_predicted < SOCK_AGENT_TRACKERS + 4 * 3) begin
    fail(
        $sformatf(
        "%0d tracker choices predicted and %0d checked", lowest_predicted, cover_lowest_free_checked
        ));
  end
endtask

function automatic bit unblocks_owed();
  for (int i = 0; i < SOCK_AGENT_TRACKERS; i++) begin
    if (home_txn[i].live && home_txn[i].unblock_due) return 1;
  end
  return rsp_due_q.size() > 0 || rsp_q.size() > 0;
endfunction

function automatic bit trackers_free(input int unsigned list[$]);
  foreach (list[i]) if (tracker_busy[list[i]]) return 0;
  return 1;
endfunction

function automatic bit timed_out();
  if (cycle - last_progress > idle_limit / 2) begin
    fail("directed step made no progress");
    return 1;
  end
  return 0;
endfunction

// A second F message from a home whose snoop is still open breaks the rule
// of one message a home. It is reported and dropped, and the open snoop
// ends as usual. A new F message from that home right after the answer
// has left is legal and is served.
task automatic run_second_snoop();
  int h;
  cz_hdr_t hdr;
  pkt_t pkt;
  int unsigned saved_snp;
  drain();
  for (int unsigned round = 0; round < 6; round++) begin
    // Even rounds keep the snoop in the arrival queue, odd rounds let it
    // go over SNP and hold its answer
    saved_snp = snp_ready_pct;
    if (round % 2 == 0) snp_ready_pct = 0;
    else hold_answers = 1;
    h = int'(rand_home());
    #1 gen_snoop(h);
    while (!snoop[h].taken && !timed_out()) @(posedge clk);
    if (round % 2 == 1) begin
      while (!snoop[h].forwarded && !timed_out()) @(posedge clk);
    end
    hdr = snoop[h].f;
    hdr.msg = round % 3 == 0 ? MSG_INV : round % 3 == 1 ? MSG_FWDGETS : MSG_RECALL;
    hdr.line = rand_line();
    pkt.hdr = cz_payload_t'(hdr);
    pkt.data = '0;
    pkt.flits = 0;
    pkt.due = cycle;
    err_expected.push_back('{code: ERR_UNEXPECTED, msg: hdr.msg, line: hdr.line});
    #1 f_q.push_back(pkt);
    while (f_q.size() > 0 || f_v) @(posedge clk);
    repeat (5) @(posedge clk);
    if (snoop[h].live && err_expected.size() == 0) cover_second_snoop_reported++;
    snp_ready_pct = saved_snp;
    hold_answers  = 0;
    while (snoop[h].live && !timed_out()) @(posedge clk);
    // The home's next F message as soon as the model has the answer
    #1 gen_snoop(h);
    cover_snoop_home_reused++;
    while (snoop[h].live && !timed_out()) @(posedge clk);
  end
  drain();
  if (cover_second_snoop_reported == 0) fail("no second F message met an open snoop");
endtask

// Reports pile up behind held records: unexpected InvAcks on class R,
// MemReads on class F and RemoteUnblocks for idle trackers, all back to
// back, faster than o_err takes them. The log counts every error, so every
// report must come out, each with a record of its own source.
task automatic run_error_burst();
  cz_hdr_t hdr;
  cz_sock_hdr_t link_hdr;
  pkt_t pkt;
  cz_err_rec_t provoked[$];
  int unsigned provoked_count[3];
  int unsigned seen_count[3];
  int unsigned group;
  int unsigned repeats;
  int unsigned saved_gap;
  int unsigned saved_ready;
  bit found;
  drain();
  saved_gap = gap_pct;
  saved_ready = r_ready_pct;
  gap_pct = 0;
  r_ready_pct = 100;
  err_collect = 1;
  err_seen.delete();
  for (int unsigned g = 0; g < 3; g++) provoked_count[g] = 0;
  for (int unsigned m = 0; m < 8; m++) begin
    hdr = '0;
    hdr.dst = DUT_NODE;
    hdr.src = rand_home();
    hdr.dunit = UNIT_SOCK_AGENT;
    hdr.msg = MSG_INVACK;
    hdr.txn = TXN_W'(20 + m);
    hdr.line = rand_line();
    pkt.hdr = cz_payload_t'(hdr);
    pkt.data = '0;
    pkt.flits = 0;
    pkt.due = cycle;
    provoked.push_back('{code: ERR_UNEXPECTED, msg: MSG_INVACK, line: hdr.line});
    provoked_count[0]++;
    resp_in_q.push_back(pkt);
    hdr.src  = cz_node_t'(8 + m);
    hdr.msg  = MSG_MEMREAD;
    hdr.line = rand_line();
    pkt.hdr  = cz_payload_t'(hdr);
    provoked.push_back('{code: ERR_UNEXPECTED, msg: MSG_MEMREAD, line: hdr.line});
    provoked_count[1]++;
    f_q.push_back(pkt);
  end
  for (int unsigned m = 0; m < 6; m++) begin
    link_hdr = '0;
    link_hdr.kind = RSP_UNBLOCK;
    link_hdr.line = rand_line();
    link_hdr.agent_trk = SOCK_TRK_W'(30 + m);
    pkt.hdr = cz_payload_t'(link_hdr);
    provoked.push_back('{code: ERR_UNEXPECTED, msg: MSG_UNBLOCK, line: link_hdr.line});
    provoked_count[2]++;
    rsp_q.push_back(pkt);
  end
  repeat (200) @(posedge clk);
  err_collect = 0;

  // Every report counted, each with a record its source provoked
  for (int unsigned g = 0; g < 3; g++) seen_count[g] = 0;
  repeats = 0;
  foreach (err_seen[i]) begin
    group = err_seen[i].msg == MSG_INVACK ? 0 : err_seen[i].msg == MSG_MEMREAD ? 1 : 2;
    seen_count[group]++;
    found = 0;
    foreach (provoked[p]) if (provoked[p] == err_seen[i]) found = 1;
    if (!found) begin
      fail($sformatf(
           "error report code %0d message %0d line %h that no test provoked",
           err_seen[i].code,
           err_seen[i].msg,
           err_seen[i].line
           ));
    end
    for (int j = 0; j < i; j++) begin
      if (err_seen[j] == err_seen[i]) begin
        repeats++;
        break;
      end
    end
  end
  for (int unsigned g = 0; g < 3; g++) begin
    if (seen_count[g] != provoked_count[g]) begin
      fail($sformatf(
           "source of group %0d: %0d reports for %0d errors", g, seen_count[g], provoked_count[g]));
    end
  end
  $display("error burst: %0d errors, %0d reports, %0d of them with a repeated record",
           provoked.size(), err_seen.size(), repeats);
  cover_error_repeated += repeats;
  if (repeats == 0) fail("no report waited behind a held record");

  // Traffic again
  gap_pct = saved_gap;
  r_ready_pct = saved_ready;
  generating = 1;
  snooping = 1;
  num_ops = reqs_made + 300;
  num_snoops = snoops_made + 80;
  while (reqs_made < num_ops || snoops_made < num_snoops) @(posedge clk);
  drain();
endtask

// A GetM granted M whose answer is held at the link when the link goes
// down is handed back with PutM. Before its PutAck a snoop of each kind for
// the line comes in, and the forwards and the owner Recall are answered
// from the tracker's data.
task automatic run_hand_back();
  int idx;
  int unsigned txn;
  int h;
  cz_hdr_t hdr;
  pkt_t pkt;
  int unsigned saved_rspa;
  int unsigned saved_err;
  int unsigned served;
  cz_msg_e kinds[5];
  kinds = '{MSG_FWDGETS, MSG_FWDGETM, MSG_FWDREADONCE, MSG_RECALL, MSG_INV};
  drain();
  saved_err = err_pct;
  err_pct = 0;
  served = cover_hand_back_snoop;
  for (int unsigned round = 0; round < 10; round++) begin
    saved_rspa = rspa_ready_pct;
    rspa_ready_pct = 0;
    hold_put_acks = 1;
    #1 gen_request(1'b0, REQ_GETM);
    idx = -1;
    for (int i = 0; i < FAR_TRACKERS; i++) if (far[i].live) idx = i;
    if (idx < 0) begin
      fail("hand-back: no GetM made");
      break;
    end
    while (!far[idx].issued && !timed_out()) @(posedge clk);
    txn = far[idx].txn;
    while (!home_txn[txn].resp_done && !timed_out()) @(posedge clk);
    repeat (4) @(posedge clk);
    #1 link_down_req = 1;
    while (!(home_txn[txn].give && home_txn[txn].give_sent) && !timed_out()) @(posedge clk);
    h = int'(rand_home());
    hdr = '0;
    hdr.dst = DUT_NODE;
    hdr.src = cz_node_t'(h);
    hdr.dunit = UNIT_SOCK_AGENT;
    hdr.msg = kinds[round % 5];
    hdr.runit = hdr.msg == MSG_FWDREADONCE ? UNIT_IOP : UNIT_AGENT;
    hdr.line = home_txn[txn].line;
    hdr.req = rand_home();
    hdr.txn = TXN_W'($urandom);
    hdr.trk = TRK_W'($urandom);
    hdr.owner = hdr.msg == MSG_RECALL;
    snoop[h] = snoop_empty();
    snoop[h].live = 1;
    snoop[h].f = hdr;
    pkt.hdr = cz_payload_t'(hdr);
    pkt.data = '0;
    pkt.flits = 0;
    pkt.due = cycle;
    f_q.push_back(pkt);
    snoops_made++;
    while (snoop[h].live && !timed_out()) @(posedge clk);
    hold_put_acks = 0;
    foreach (held_put_ack_q[i]) begin
      held_put_ack_q[i].due = cycle;
      resp_in_q.push_back(held_put_ack_q[i]);
    end
    held_put_ack_q.delete();
    rspa_ready_pct = saved_rspa;
    while (closed_since < 3 && !timed_out()) @(posedge clk);
    #1 link_up_req = 1;
    @(posedge clk);
    drain();
  end
  err_pct = saved_err;
  if (cover_hand_back_snoop - served != 8) begin
    fail($sformatf("%0d snoops answered from handed-back data, not 8",
                   cover_hand_back_snoop - served));
  end
endtask

task automatic run_scenario(input string name);
  case (name)
    "random": run_random();
    "unexpected": run_unexpected();
    "latency": run_latency();
    "lowest_free": run_lowest_free();
    "second_snoop": run_second_snoop();
    "error_burst": run_error_burst();
    "hand_back": run_hand_back();
    default: fail($sformatf("unknown scenario %s", name));
  endcase
endtask

task automatic final_checks();
  if (!closed) fail("proxy agent not closed at the end");
  if (req_credits != REQ_CREDITS) begin
    fail($sformatf("%0d of %0d REQ credits back at the end", req_credits, REQ_CREDITS));
  end
  if (line_credits != LINE_CREDITS) begin
    fail($sformatf("%0d of %0d line credits back at the end", line_credits, LINE_CREDITS));
  end
  if (snp_credits != SNP_CREDITS) begin
    fail($sformatf("%0d of %0d SNP credits back at the end", snp_credits, SNP_CREDITS));
  end
  foreach (err_expected[i]) begin
    fail($sformatf(
         "expected error report for message %0d line %h not seen",
         err_expected[i].msg,
         err_expected[i].line
         ));
  end
endtask

task automatic print_cover();
  $display("COVER sock_agent_req_gets %0d sock_agent_req_getm %0d sock_agent_req_upgrade %0d",
           cover_req_kind[REQ_GETS], cover_req_kind[REQ_GETM], cover_req_kind[REQ_UPGRADE]);
  $display("COVER sock_agent_req_readonce %0d sock_agent_req_amo %0d sock_agent_req_writeline %0d",
           cover_req_kind[REQ_READONCE], cover_req_kind[REQ_AMO], cover_req_kind[REQ_WRITELINE]);
  $display("COVER sock_agent_req_writepartial %0d sock_agent_req_pute %0d sock_agent_req_putm %0d",
           cover_req_kind[REQ_WRITEPARTIAL], cover_req_kind[REQ_PUTE], cover_req_kind[REQ_PUTM]);
  $display("COVER sock_agent_req_downgrade %0d sock_agent_error_answer %0d",
           cover_req_kind[REQ_DOWNGRADE], cover_error_answer);
  $display(
      "COVER sock_agent_snoop_invack %0d sock_agent_snoop_recallack %0d sock_agent_snoop_recalldata %0d",
      cover_snoop_answer[RSP_INVACK], cover_snoop_answer[RSP_RECALLACK],
      cover_snoop_answer[RSP_RECALLDATA]);
  $display(
      "COVER sock_agent_snoop_copyback %0d sock_agent_snoop_data %0d sock_agent_snoop_nocopy %0d",
      cover_snoop_answer[RSP_COPYBACK], cover_snoop_answer[RSP_FWDDATA],
      cover_snoop_answer[RSP_NOCOPY]);
  $display("COVER sock_agent_copyback_dirty %0d sock_agent_snoop_answered_locally %0d",
           cover_copyback_dirty, cover_snoop_local);
  $display("COVER sock_agent_invack_before_data %0d sock_agent_invack_after_data %0d",
           cover_invack_before_data, cover_invack_after_data);
  $display("COVER sock_agent_link_down_in_traffic %0d sock_agent_link_up_after_closed %0d",
           cover_link_down, cover_link_up_again);
  $display("COVER sock_agent_unblock_in_closing %0d sock_agent_reset_in_traffic %0d",
           cover_unblock_in_closing, cover_reset_in_traffic);
  $display("COVER sock_agent_first_cycle_flits %0d sock_agent_trackers_all_busy %0d",
           cover_first_cycle_flit, cover_trackers_all_busy);
  $display("COVER sock_agent_line_buffers_all_busy %0d sock_agent_snoops_16_open %0d",
           cover_line_buffers_all_busy, cover_snoops_16_open);
  $display("COVER sock_agent_unexpected_logged %0d sock_agent_same_line_open %0d",
           cover_unexpected_logged, cover_same_line_open);
  $display("COVER sock_agent_latency_measured %0d sock_agent_rsp_back_to_back %0d",
           cover_latency_measured, cover_rsp_back_to_back);
  $display("COVER sock_agent_lowest_free_checked %0d sock_agent_second_snoop_reported %0d",
           cover_lowest_free_checked, cover_second_snoop_reported);
  $display("COVER sock_agent_snoop_home_reused %0d sock_agent_error_repeated %0d",
           cover_snoop_home_reused, cover_error_repeated);
  $display("COVER sock_agent_hand_back_pute %0d sock_agent_hand_back_putm %0d",
           cover_hand_back[0], cover_hand_back[1]);
  $display("COVER sock_agent_hand_back_snoop %0d", cover_hand_back_snoop);
endtask

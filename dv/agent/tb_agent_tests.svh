// Directed cases of the agent testbench, one per race or limit. Included in
// tb_agent; each runs from the main initial block.

task automatic tick(input int unsigned cycles);
  repeat (cycles) begin
    @(posedge clk);
    watchdog();
  end
endtask

task automatic wait_line_done(input int unsigned idx);
  while (l2_out[idx] || h_busy[idx] || forced_tx[idx].size() != 0 || f_out[idx] != 0) begin
    tick(1);
  end
endtask

task automatic wait_all_done();
  while (!(l2_out_count == 0 && req_beats.size() == 0 && !req_v && net_idle())) begin
    tick(1);
  end
endtask

task automatic wait_at_home(input int unsigned idx, input cz_msg_e msg);
  while (!hq_has(idx, msg)) begin
    tick(1);
  end
endtask

task automatic wait_other(input int unsigned idx, input tx_e kind);
  forced_tx[idx].push_back(kind);
  while (forced_tx[idx].size() != 0 || h_busy[idx]) begin
    tick(1);
  end
endtask

// Bring a line into the L2 in E (no other sharers) or M
task automatic own_line(input int unsigned idx, input bit dirty);
  h_others[idx] = 0;
  h_dut_shr[idx] = 1'b0;
  h_coarse[idx] = 1'b0;
  h_own[idx] = OWN_NONE;
  l2_issue(idx, dirty ? L2_GETM : L2_GETS);
  wait_line_done(idx);
  if (dirty) begin
    l2_store_line(idx);
  end
  check(l2_st[idx] == (dirty ? L2_STATE_M : L2_STATE_E), "line not owned after its fill");
endtask

// Bring a line into the L2 in S, named by a pointer beside one other sharer
task automatic share_line(input int unsigned idx);
  h_others[idx] = 1;
  h_dut_shr[idx] = 1'b0;
  h_coarse[idx] = 1'b0;
  h_own[idx] = OWN_NONE;
  l2_issue(idx, L2_GETS);
  wait_line_done(idx);
  check(l2_st[idx] == L2_STATE_S, "line not shared after its fill");
endtask

// Evict an owned line and hold its Put at home once it has left the agent
task automatic evict_held(input int unsigned idx);
  home_hold[idx] = 1'b1;
  l2_issue(idx, l2_st[idx] == L2_STATE_M ? L2_PUTM : L2_PUTE);
  wait_at_home(idx, l2_st[idx] == L2_STATE_M ? MSG_PUTM : MSG_PUTE);
  while (l2_out[idx]) begin
    tick(1);
  end
endtask

task automatic check(input bit ok, input string what);
  if (!ok) begin
    fail(what);
  end
endtask

// Forwards and an owner Recall served from a writeback buffer, and the
// stale Put that follows
task automatic case_fwd_wb();
  tx_e kinds[4] = '{TX_GETS, TX_GETM, TX_READONCE, TX_RECALL};
  for (int unsigned k = 0; k < 4; k++) begin
    for (int unsigned dirty = 0; dirty < 2; dirty++) begin
      int unsigned idx;
      idx = 2 * k + dirty;
      own_line(idx, dirty[0]);
      evict_held(idx);
      wait_other(idx, kinds[k]);
      home_hold[idx] = 1'b0;
      // A miss right after must wait for the PutAck
      l2_issue(idx, L2_GETS);
      wait_all_done();
    end
  end
endtask

// Inv and Recall reaching a pending Upgrade, before and after the Upgrade
// has left the agent
task automatic case_upgrade_inv();
  tx_e kinds[2] = '{TX_GETM, TX_RECALL};
  for (int unsigned k = 0; k < 2; k++) begin
    int unsigned idx;
    // The Upgrade is already at home
    idx = 4 * k;
    share_line(idx);
    home_hold[idx] = 1'b1;
    l2_issue(idx, L2_UPGRADE);
    wait_at_home(idx, MSG_UPGRADE);
    wait_other(idx, kinds[k]);
    home_hold[idx] = 1'b0;
    wait_line_done(idx);
    check(l2_st[idx] == L2_STATE_M, "Upgrade did not end in M");

    // The Upgrade is still in the agent and must leave as GetM. Four misses
    // ahead of it fill the class Q output while the NI takes nothing.
    idx = 4 * k + 1;
    share_line(idx);
    txq_ready_pct = 0;
    for (int unsigned j = 0; j < 4; j++) begin
      l2_issue(12 + 4 * k + j, L2_GETS);
    end
    l2_issue(idx, L2_UPGRADE);
    tick(10);
    wait_other(idx, kinds[k]);
    txq_ready_pct = 70;
    home_hold[idx] = 1'b1;
    while (hq[idx].size() == 0) begin
      tick(1);
    end
    check(hq[idx][0].hdr.msg == MSG_GETM, "Upgrade hit by Inv or Recall did not leave as GetM");
    home_hold[idx] = 1'b0;
    wait_line_done(idx);
    check(l2_st[idx] == L2_STATE_M, "Upgrade did not end in M");

    // An Upgrade that no probe reaches gets its Grant
    idx = 4 * k + 2;
    share_line(idx);
    l2_issue(idx, L2_UPGRADE);
    wait_line_done(idx);
    check(l2_st[idx] == L2_STATE_M, "Upgrade did not end in M");
  end
  wait_all_done();
endtask

// A non-owner Recall and an Inv meeting a writeback buffer that home no
// longer counts as the owner's: both are answered without data
task automatic case_recall_stale_wb();
  tx_e kinds[2] = '{TX_RECALL, TX_GETM};
  for (int unsigned k = 0; k < 2; k++) begin
    for (int unsigned dirty = 0; dirty < 2; dirty++) begin
      int unsigned idx;
      idx = 2 * k + dirty;
      own_line(idx, dirty[0]);
      evict_held(idx);
      // FwdGetS is served from the buffer and leaves the tile a sharer
      wait_other(idx, TX_GETS);
      check(h_dut_shr[idx], "tile not a sharer after FwdGetS");
      wait_other(idx, kinds[k]);
      home_hold[idx] = 1'b0;
      wait_all_done();
    end
  end
endtask

// InvAcks before the Data or Grant that carries their count
task automatic case_acks_first();
  data_delay = 150;
  for (int unsigned k = 0; k < 3; k++) begin
    h_others[k] = k + 1;
    h_own[k] = OWN_NONE;
    l2_issue(k, L2_GETM);
  end
  wait_all_done();
  for (int unsigned k = 3; k < 6; k++) begin
    share_line(k);
  end
  for (int unsigned k = 3; k < 6; k++) begin
    h_others[k] = k - 1;
    l2_issue(k, L2_UPGRADE);
  end
  wait_all_done();
  // And the other way round: acknowledgements long after the Data
  data_delay = 0;
  ack_delay = 150;
  for (int unsigned k = 6; k < 9; k++) begin
    h_others[k] = k - 4;
    h_own[k] = OWN_NONE;
    l2_issue(k, L2_GETM);
  end
  wait_all_done();
  data_delay = -1;
  ack_delay = -1;
endtask

// Every tracker busy, then every writeback buffer busy
task automatic case_full();
  int unsigned seen;
  fill_ready_pct = 0;
  for (int unsigned k = 0; k < AGENT_MSHRS + 4; k++) begin
    l2_issue(k, k % 2 == 0 ? L2_GETS : L2_GETM);
  end
  tick(400);
  seen = 0;
  for (int unsigned k = 0; k < AGENT_MSHRS + 4; k++) begin
    if (h_busy[k] || hq[k].size() != 0) begin
      seen++;
    end
  end
  check(seen == AGENT_MSHRS, $sformatf("%0d requests left the agent with fills stalled", seen));
  check(l2_req_valid && !l2_req_ready, "request taken with every tracker busy");
  fill_ready_pct = 70;
  wait_all_done();

  for (int unsigned k = 0; k < AGENT_WBS + 2; k++) begin
    if (l2_st[k] == L2_STATE_S) begin
      l2_st[k] = L2_STATE_I;
    end
    if (l2_st[k] == L2_STATE_I) begin
      own_line(k, 1'b1);
    end
    home_hold[k] = 1'b1;
  end
  for (int unsigned k = 0; k < AGENT_WBS + 2; k++) begin
    l2_issue(k, l2_st[k] == L2_STATE_M ? L2_PUTM : L2_PUTE);
  end
  tick(300);
  seen = 0;
  for (int unsigned k = 0; k < AGENT_WBS + 2; k++) begin
    seen += hq[k].size();
  end
  check(seen == AGENT_WBS, $sformatf("%0d Puts left the agent with PutAcks held", seen));
  check(l2_req_valid && !l2_req_ready, "eviction taken with every writeback buffer busy");
  for (int unsigned k = 0; k < AGENT_WBS + 2; k++) begin
    home_hold[k] = 1'b0;
  end
  wait_all_done();
endtask

// A Put that waits at the L2 port while a probe takes its line. The agent
// still takes the Put and home drops it.
task automatic case_put_loses();
  tx_e kinds[3] = '{TX_GETM, TX_GETS, TX_RECALL};
  for (int unsigned k = 0; k < AGENT_WBS; k++) begin
    own_line(k, 1'b1);
  end
  for (int unsigned k = 0; k < 3; k++) begin
    own_line(AGENT_WBS + k, k[0]);
  end
  for (int unsigned k = 0; k < AGENT_WBS; k++) begin
    evict_held(k);
  end
  for (int unsigned k = 0; k < 3; k++) begin
    int unsigned idx;
    idx = AGENT_WBS + k;
    home_hold[idx] = 1'b1;
    l2_issue(idx, l2_st[idx] == L2_STATE_M ? L2_PUTM : L2_PUTE);
  end
  tick(20);
  for (int unsigned k = 0; k < 3; k++) begin
    wait_other(AGENT_WBS + k, kinds[k]);
  end
  check(!l2_req_ready, "eviction taken with every writeback buffer busy");
  for (int unsigned k = 0; k < AGENT_WBS + 3; k++) begin
    home_hold[k] = 1'b0;
  end
  wait_all_done();
endtask

// Messages no state expects are reported and dropped
task automatic case_unexpected();
  cz_hdr_t hdr;
  line_bits_t junk;
  junk = rand_line_data();
  // Data for a free tracker, its flits dropped
  hdr = new_hdr(0, MSG_DATA);
  hdr.txn = 5'd3;
  hdr.grant = GRANT_M;
  err_expect.push_back('{code: ERR_UNEXPECTED, msg: MSG_DATA, line: hdr.line});
  send_r(hdr, junk, 0);
  tick(40);
  // InvAck for a free tracker
  hdr = new_hdr(1, MSG_INVACK);
  hdr.txn = 5'd7;
  err_expect.push_back('{code: ERR_UNEXPECTED, msg: MSG_INVACK, line: hdr.line});
  send_r(hdr, '0, 0);
  tick(40);
  // PutAck for an idle writeback buffer
  hdr = new_hdr(2, MSG_PUTACK);
  hdr.txn = 5'd17;
  err_expect.push_back('{code: ERR_UNEXPECTED, msg: MSG_PUTACK, line: hdr.line});
  send_r(hdr, '0, 0);
  tick(40);
  // A class F message the agent never serves
  hdr = new_hdr(3, MSG_MEMREAD);
  err_expect.push_back('{code: ERR_UNEXPECTED, msg: MSG_MEMREAD, line: hdr.line});
  send_f(hdr, 0);
  tick(40);
  // Grant for a GetS
  h_others[4] = 0;
  home_hold[4] = 1'b1;
  l2_issue(4, L2_GETS);
  wait_at_home(4, MSG_GETS);
  hdr = new_hdr(4, MSG_GRANT);
  hdr.txn = hq[4][0].hdr.txn;
  err_expect.push_back('{code: ERR_UNEXPECTED, msg: MSG_GRANT, line: hdr.line});
  send_r(hdr, '0, 0);
  tick(40);
  home_hold[4] = 1'b0;

  // Data again for a tracker that holds its Data and waits for InvAcks. The
  // second copy carries other data, which must not reach the fill.
  h_others[5] = 2;
  h_dut_shr[5] = 1'b0;
  h_coarse[5] = 1'b0;
  h_own[5] = OWN_NONE;
  home_hold[5] = 1'b1;
  l2_issue(5, L2_GETM);
  wait_at_home(5, MSG_GETM);
  hdr = new_hdr(5, MSG_DATA);
  hdr.txn = hq[5][0].hdr.txn;
  hdr.grant = GRANT_M;
  data_delay = 0;
  ack_delay = 300;
  home_hold[5] = 1'b0;
  while (hq[5].size() != 0 || rsp_undelivered[5] > 2) begin
    tick(1);
  end
  check(l2_out[5], "GetM completed before its InvAcks");
  err_expect.push_back('{code: ERR_UNEXPECTED, msg: MSG_DATA, line: hdr.line});
  rsp_undelivered[5]++;
  send_r(hdr, ~gold[5], 0);
  wait_line_done(5);
  check(l2_st[5] == L2_STATE_M, "GetM did not end in M");
  data_delay = -1;
  ack_delay = -1;

  // The stray messages left nothing behind
  for (int unsigned k = 0; k < 4; k++) begin
    l2_issue(k, L2_GETM);
  end
  wait_all_done();

  // A forward for a line that is nowhere in the tile is answered with err
  // and zero data, and reported
  check(l2_st[6] == L2_STATE_I, "line 6 held before the stray forward");
  h_own[6] = OWN_DUT;
  fwd_err_expect[6] = 1'b1;
  err_expect.push_back('{code: ERR_UNEXPECTED, msg: MSG_FWDGETM, line: line_of(6)});
  wait_other(6, TX_GETM);
  fwd_err_expect[6] = 1'b0;

  // An Inv that finds the line in M is acknowledged and reported
  own_line(7, 1'b1);
  h_own[7] = OWN_NONE;
  h_dut_shr[7] = 1'b1;
  err_expect.push_back('{code: ERR_UNEXPECTED, msg: MSG_INV, line: line_of(7)});
  wait_other(7, TX_GETM);
  check(l2_st[7] == L2_STATE_I, "Inv left the L2 a copy");
  tick(20);
endtask

// An unserved class F message, reported at intake
task automatic stray_f(input int unsigned idx, input int unsigned delay);
  cz_hdr_t hdr;
  hdr = new_hdr(idx, MSG_MEMREAD);
  err_expect.push_back('{code: ERR_UNEXPECTED, msg: MSG_MEMREAD, line: hdr.line});
  err_reports_expected++;
  send_f(hdr, delay);
endtask

// A response no tracker or writeback buffer waits for
task automatic stray_r(input int unsigned idx, input cz_msg_e msg, input int unsigned delay);
  cz_hdr_t hdr;
  hdr = new_hdr(idx, msg);
  hdr.txn = msg == MSG_PUTACK ? TXN_WB_BASE + TXN_W'(1) : TXN_W'(idx % AGENT_MSHRS);
  hdr.grant = GRANT_M;
  err_expect.push_back('{code: ERR_UNEXPECTED, msg: msg, line: hdr.line});
  err_reports_expected++;
  send_r(hdr, msg == MSG_DATA ? rand_line_data() : '0, delay);
endtask

// Keep an unserved class F message due every cycle while spraying is set
bit spraying;

task automatic spray_intake();
  while (spraying) begin
    while (f_q.size() < 2) begin
      stray_f(8 + err_reports_expected % 8, 0);
    end
    tick(1);
  end
endtask

// Errors of several agent sources in one cycle. An unserved class F message
// is taken in every cycle while stray responses and a forward with no copy
// are reported, so each of those reports meets an intake report, and every
// one of them must reach the error port.
task automatic case_err_same_cycle();
  err_any_order = 1'b1;
  spraying = 1'b1;
  fork
    spray_intake();
  join_none

  // Intake beside the trackers and the writeback buffers
  for (int unsigned k = 0; k < 4; k++) begin
    stray_r(16 + k, MSG_INVACK, 5 * k + 1);
    stray_r(20 + k, MSG_DATA, 5 * k + 3);
    stray_r(16 + k, MSG_PUTACK, 5 * k + 4);
  end
  while (r_q.size() != 0 || r_open) begin
    tick(1);
  end
  tick(4);

  // Intake beside the reply to a forward that finds no copy
  h_own[6] = OWN_DUT;
  fwd_err_expect[6] = 1'b1;
  err_expect.push_back('{code: ERR_UNEXPECTED, msg: MSG_FWDGETM, line: line_of(6)});
  err_reports_expected++;
  wait_other(6, TX_GETM);
  fwd_err_expect[6] = 1'b0;
  tick(4);

  spraying = 1'b0;
  wait_all_done();
  tick(20);

  check(err_meet[AGENT_ERR_TRACKER], "no tracker report in the cycle of an intake report");
  check(err_meet[AGENT_ERR_PUTACK], "no PutAck report in the cycle of an intake report");
  check(err_meet[AGENT_ERR_REPLY], "no reply report in the cycle of an intake report");
endtask

// One AMO with chosen fields
task automatic issue_amo(input int unsigned idx, input cz_amo_e op, input bit dw,
                         input logic [OFFSET_W-1:0] offset, input logic [63:0] operand);
  int unsigned bad_pct;
  bad_pct = amo_bad_pct;
  amo_bad_pct = 0;
  l2_issue(idx, L2_AMO);
  amo_bad_pct = bad_pct;
  req_beats[$].amo_op = op;
  req_beats[$].amo_dw = dw;
  req_beats[$].offset = offset;
  req_beats[$].data = {64'(~operand), operand};
  l2_amo[idx] = req_beats[$];
endtask

// AMOs with the L2 holding the line in M, E, S and I. Home recalls the
// requester's own copy before it answers, so the agent must serve that
// Recall while its AMO waits.
task automatic case_amo();
  line_bits_t kept;
  own_line(0, 1'b1);
  own_line(1, 1'b0);
  share_line(2);
  for (int unsigned k = 0; k < 4; k++) begin
    l2_issue(k, L2_AMO);
  end
  wait_all_done();
`ifndef CZ_NO_AMO
  check(h_last_answer[0] == MSG_RECALLDATA, "own M copy not recalled with RecallData");
  check(h_last_answer[1] == MSG_RECALLDATA, "own E copy not recalled with RecallData");
  check(h_last_answer[2] == MSG_RECALLACK, "own S copy not recalled with RecallAck");
`endif

  // Behind a pending writeback: the AMO waits in the agent for the PutAck
  if (l2_st[0] != L2_STATE_M) begin
    l2_st[0] = L2_STATE_I;
    own_line(0, 1'b1);
  end
  evict_held(0);
  l2_issue(0, L2_AMO);
  tick(100);
  check(l2_out[0], "AMO completed while the writeback of its line was pending");
  check(hq[0].size() == 1, "AMO left the agent while the writeback of its line was pending");
  home_hold[0] = 1'b0;
  wait_all_done();

  // Extremes at both sizes, upper and lower word of a doubleword
  for (int unsigned k = 0; k < 8; k++) begin
    gold[4+k][255:0] = {64'h8000_0000_0000_0000, 64'h7FFF_FFFF_FFFF_FFFF,
                        64'hFFFF_FFFF_8000_0000, 64'h7FFF_FFFF_FFFF_FFFF};
  end
  issue_amo(4, AMO_ADD, 1'b1, 6'd0, 64'd1);
  issue_amo(5, AMO_MIN, 1'b1, 6'd8, 64'd5);
  issue_amo(6, AMO_MAXU, 1'b1, 6'd24, 64'd1);
  issue_amo(7, AMO_ADD, 1'b0, 6'd0, 64'd1);
  issue_amo(8, AMO_MIN, 1'b0, 6'd4, 64'h0000_0000_7FFF_FFFF);
  issue_amo(9, AMO_MAX, 1'b0, 6'd12, 64'hFFFF_FFFF_0000_0001);
  issue_amo(10, AMO_SWAP, 1'b0, 6'd60, 64'h1234_5678_9ABC_DEF0);
  issue_amo(11, AMO_XOR, 1'b1, 6'd56, 64'hFFFF_0000_FFFF_0000);
  wait_all_done();

`ifndef CZ_NO_AMO
  // Error outcomes leave memory alone: misaligned at each size, an
  // unknown operation, and a memory read error
  for (int unsigned k = 0; k < 4; k++) begin
    kept = gold[12+k];
    unique case (k)
      0: issue_amo(12 + k, AMO_ADD, 1'b0, 6'd6, 64'd1);
      1: issue_amo(12 + k, AMO_ADD, 1'b1, 6'd12, 64'd1);
      2: issue_amo(12 + k, cz_amo_e'(4'd12), 1'b1, 6'd0, 64'd1);
      default: begin
        err_pct = 100;
        issue_amo(12 + k, AMO_SWAP, 1'b1, 6'd0, 64'd1);
      end
    endcase
    wait_line_done(12 + k);
    err_pct = 0;
    check(expect_fill_err[12+k], "AMO error outcome without err");
    check(gold[12+k] == kept, "AMO with an error outcome changed memory");
  end
`endif
  wait_all_done();
endtask

// FwdReadOnce for the I/O port, from the L2 and from a writeback buffer.
// The owner keeps its state, and so does the buffer, which then still
// serves a FwdGetM.
task automatic case_readonce();
  for (int unsigned dirty = 0; dirty < 2; dirty++) begin
    int unsigned idx;
    idx = dirty;
    own_line(idx, dirty[0]);
    wait_other(idx, TX_READONCE);
    check(h_last_answer[idx] == MSG_DATA, "FwdReadOnce not answered with Data");
    check(l2_st[idx] == (dirty ? L2_STATE_M : L2_STATE_E), "FwdReadOnce changed the L2 state");
    check(h_own[idx] == OWN_DUT, "FwdReadOnce changed the owner");
    // The owner still serves a later forward
    wait_other(idx, TX_GETS);
    check(l2_st[idx] == L2_STATE_S, "FwdGetS after FwdReadOnce did not leave S");

    idx = 2 + dirty;
    own_line(idx, dirty[0]);
    evict_held(idx);
    wait_other(idx, TX_READONCE);
    check(h_last_answer[idx] == MSG_DATA, "FwdReadOnce not answered with Data from the buffer");
    wait_other(idx, TX_GETM);
    check(h_last_answer[idx] == MSG_DATA, "FwdGetM after FwdReadOnce not served from the buffer");
    home_hold[idx] = 1'b0;
    wait_all_done();
  end
endtask

// Counterexample inv_to_acked_wb. The tile evicts E and home takes the
// PutE, but its PutAck is held in the network. Meanwhile another tile's
// upgrade finds the entry coarse with this tile's group set and sends Inv,
// which must be acknowledged without touching the buffer.
task automatic case_inv_to_acked_wb();
  for (int unsigned dirty = 0; dirty < 2; dirty++) begin
    int unsigned idx;
    idx = dirty;
    own_line(idx, dirty[0]);
    putack_hold[idx] = 1'b1;
    evict_held(idx);
    home_hold[idx] = 1'b0;
    while (hq[idx].size() != 0 || !putack_in_flight(idx)) begin
      tick(1);
    end
    check(h_own[idx] == OWN_NONE, "home still names the tile as owner after its Put");

    // Cache 1 in E, then cache 2's GetS makes the entry coarse with group 0
    h_others[idx] = 2;
    h_coarse[idx] = 1'b1;
    wait_other(idx, TX_GETM);
    check(inv_meets_acked_wb[idx] != 0, "Inv not taken while the PutAck was in flight");
    check(h_last_answer[idx] == MSG_INVACK, "Inv to a writeback buffer not answered with InvAck");

    // The buffer still retires on its PutAck, and the line can be missed again
    putack_hold[idx] = 1'b0;
    wait_all_done();
    l2_issue(idx, L2_GETS);
    wait_all_done();
    check(l2_st[idx] == L2_STATE_S, "miss after the writeback did not fill S");
  end
endtask

// Counterexample inv_keeps_upgrade_copy. The tile and one other share the
// line by pointers and both upgrade. The other's Upgrade wins and sends Inv
// to this tile while its Upgrade waits at home. The Inv must take the S
// copy, and the Upgrade is then answered with Data as a GetM.
task automatic case_inv_keeps_upgrade_copy();
  int unsigned idx;
  idx = 0;
  share_line(idx);
  home_hold[idx] = 1'b1;
  l2_issue(idx, L2_UPGRADE);
  wait_at_home(idx, MSG_UPGRADE);
  wait_other(idx, TX_GETM);
  check(probe_inv_upgrade[idx] != 0, "Inv did not probe the S copy of a pending Upgrade");
  check(l2_st[idx] == L2_STATE_I, "S copy kept after the Inv to a pending Upgrade");
  check(l2_out[idx], "Upgrade completed before home served it");
  home_hold[idx] = 1'b0;
  wait_line_done(idx);
  check(l2_last_fill[idx] == FILL_M, "Upgrade that lost its copy not filled with FILL_M");
  check(l2_st[idx] == L2_STATE_M, "Upgrade did not end in M");
  wait_all_done();
endtask

// Counterexample upgrade_after_silent_evict. The tile holds S named by a
// pointer and upgrades, and home answers with Grant. The L2 keeps the S
// line while the Upgrade is outstanding, so the Grant completes it with the
// data the L2 already holds.
task automatic case_upgrade_after_silent_evict();
  int unsigned idx;
  idx = 0;
  share_line(idx);
  home_hold[idx] = 1'b1;
  l2_issue(idx, L2_UPGRADE);
  wait_at_home(idx, MSG_UPGRADE);
  tick(200);
  check(l2_st[idx] == L2_STATE_S, "S line dropped while its Upgrade was outstanding");
  home_hold[idx] = 1'b0;
  wait_line_done(idx);
  check(l2_last_fill[idx] == FILL_UPGRADE, "Upgrade from a named sharer not completed by Grant");
  check(l2_st[idx] == L2_STATE_M, "Upgrade did not end in M");
  check(l2_data[idx] == gold[idx], "line after the Grant differs from the latest value");
  wait_all_done();
endtask

task automatic run_scenario(input string name);
  case (name)
    "fwd_wb": case_fwd_wb();
    "upgrade_inv": case_upgrade_inv();
    "recall_stale_wb": case_recall_stale_wb();
    "acks_first": case_acks_first();
    "full": case_full();
    "put_loses": case_put_loses();
    "unexpected": case_unexpected();
    "amo": case_amo();
    "readonce": case_readonce();
    "err_same_cycle": case_err_same_cycle();
    "inv_to_acked_wb": case_inv_to_acked_wb();
    "inv_keeps_upgrade_copy": case_inv_keeps_upgrade_copy();
    "upgrade_after_silent_evict": case_upgrade_after_silent_evict();
    default: $fatal(1, "unknown scenario %s", name);
  endcase
  wait_all_done();
endtask

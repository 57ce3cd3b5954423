// Two-socket tests: the home as global home, with the other socket behind
// the proxy agent's unit at node K-1 (+SOCKETS=2).

// F messages to the other socket, by type
int unsigned sock_count[cz_msg_e];

always @(posedge clk) begin
  if (rst_n && txf_valid && txf_ready && txf_flit.head) begin
    cz_hdr_t h;
    h = cz_hdr_t'(txf_flit.payload);
    if (h.dunit == UNIT_SOCK_AGENT) begin
      sock_count[h.msg] = sock_count.exists(h.msg) ? sock_count[h.msg] + 1 : 1;
    end
  end
end

function automatic int unsigned to_sock(input cz_msg_e msg);
  return sock_count.exists(msg) ? sock_count[msg] : 0;
endfunction

function automatic void sock_setup(input int unsigned count, input int unsigned line_count,
                                   input int unsigned sets);
  if (!two_sockets) fail("a two-socket test needs +SOCKETS=2");
  use_nodes(count);
  nodes.push_back(REMOTE);
  use_lines(line_count, sets);
endfunction

function automatic void expect_sent(input int unsigned now, input int unsigned prior,
                                    input int unsigned more, input string what);
  if (now != prior + more) fail($sformatf("%s: %0d sent, expected %0d", what, now - prior, more));
endfunction

function automatic int unsigned lost_logged(input cz_msg_e msg);
  int unsigned count;
  count = 0;
  foreach (errors_seen[i]) begin
    if (errors_seen[i].code == ERR_LINE_LOST && errors_seen[i].msg == msg) count++;
  end
  return count;
endfunction

// Remote GetS, GetM, Upgrade, Puts, DMA and AMOs against agents
task automatic test_sock_txn();
  int unsigned count0;
  int unsigned mw0;
  sock_setup(8, 16, 4);

  // A remote GetS that misses gets E, and an agent's GetS is forwarded to
  // the other socket, which keeps S
  op(REMOTE, 0, MSG_GETS);
  expect_copy(REMOTE, 0, COPY_E);
  store(REMOTE, 0);
  count0 = to_sock(MSG_FWDGETS);
  mw0 = sent(MSG_MEMWRITE);
  op(1, 0, MSG_GETS);
  wait_quiet(2000);
  expect_sent(to_sock(MSG_FWDGETS), count0, 1, "FwdGetS to the other socket");
  expect_sent(sent(MSG_MEMWRITE), mw0, 1, "MemWrite of the dirty CopyBack");
  expect_copy(REMOTE, 0, COPY_S);
  expect_copy(1, 0, COPY_S);

  // A GetM invalidates the agent and the other socket, one ack each
  count0 = to_sock(MSG_INV);
  op(2, 0, MSG_GETM);
  expect_sent(to_sock(MSG_INV), count0, 1, "Inv to the other socket");
  expect_copy(REMOTE, 0, COPY_I);
  expect_copy(1, 0, COPY_I);

  // A remote GetM is forwarded to the owner, whose Data goes to the proxy
  store(2, 0);
  op(REMOTE, 0, MSG_GETM);
  expect_copy(REMOTE, 0, COPY_M);
  expect_copy(2, 0, COPY_I);

  // A remote PutM writes memory, and the next miss reads the new line
  store(REMOTE, 0);
  mw0 = sent(MSG_MEMWRITE);
  op(REMOTE, 0, MSG_PUTM);
  wait_quiet(2000);
  expect_sent(sent(MSG_MEMWRITE), mw0, 1, "MemWrite of the remote PutM");
  op(3, 0, MSG_GETS);
  expect_copy(3, 0, COPY_E);

  // A remote Upgrade named by the remote-socket bit gets a Grant, and the
  // Invs go to both agents with the proxy as requester
  op(1, 1, MSG_GETS);
  op(REMOTE, 1, MSG_GETS);
  op(7, 1, MSG_GETS);
  count0 = sent(MSG_GRANT);
  op(REMOTE, 1, MSG_UPGRADE);
  expect_sent(sent(MSG_GRANT), count0, 1, "Grant to the other socket");
  expect_copy(REMOTE, 1, COPY_M);
  expect_copy(1, 1, COPY_I);
  expect_copy(7, 1, COPY_I);

  // A remote Upgrade that the entry does not name is served as a GetM
  op(4, 2, MSG_GETS);
  op(5, 2, MSG_GETS);
  ag[REMOTE][2].copy = COPY_S;
  count0 = sent(MSG_GRANT);
  op(REMOTE, 2, MSG_UPGRADE);
  expect_sent(sent(MSG_GRANT), count0, 0, "Grant for an Upgrade the entry does not name");
  expect_copy(REMOTE, 2, COPY_M);

  // A remote PutE frees the line
  op(REMOTE, 3, MSG_GETS);
  mw0 = sent(MSG_MEMWRITE);
  op(REMOTE, 3, MSG_PUTE);
  expect_sent(sent(MSG_MEMWRITE), mw0, 0, "MemWrite of a PutE");
  op(4, 3, MSG_GETS);
  expect_copy(4, 3, COPY_E);

  // A DMA read of a line the other socket owns is forwarded to it
  op(REMOTE, 4, MSG_GETM);
  store(REMOTE, 4);
  count0 = to_sock(MSG_FWDREADONCE);
  iop_read(4, 1'b0);
  wait_quiet(3000);
  expect_sent(to_sock(MSG_FWDREADONCE), count0, 1, "FwdReadOnce to the other socket");
  expect_copy(REMOTE, 4, COPY_M);

  // AMOs: the other socket's AMO recalls the agents, and an agent's AMO
  // recalls the other socket's dirty line
  op(1, 5, MSG_GETS);
  op(2, 5, MSG_GETS);
  amo_issue(REMOTE, 5, AMO_ADD, 1'b1, 6'd8, 64'd5, 1'b0, 1'b0);
  wait_done(REMOTE, 5, 5000);
  expect_copy(1, 5, COPY_I);
  op(REMOTE, 6, MSG_GETM);
  store(REMOTE, 6);
  count0 = to_sock(MSG_RECALL);
  amo_issue(1, 6, AMO_XOR, 1'b0, 6'd4, 64'h55, 1'b0, 1'b0);
  wait_done(1, 6, 5000);
  expect_sent(to_sock(MSG_RECALL), count0, 1, "owner Recall to the other socket");
  expect_copy(REMOTE, 6, COPY_I);

  // A DMA write recalls an agent and the other socket
  op(1, 7, MSG_GETS);
  op(REMOTE, 7, MSG_GETS);
  iop_write(7, '1, 1'b0);
  wait_quiet(3000);
  expect_copy(REMOTE, 7, COPY_I);
  op(REMOTE, 7, MSG_GETS);
  wait_quiet(2000);
  if (errors_seen.size() != 0) fail("error logged in two-socket traffic");
endtask

// Design review row 13: tile K-1's own agent beside the other socket
task automatic test_sock_tile_k1();
  int unsigned count0;
  int unsigned stale0;
  sock_setup(8, 8, 4);

  // Tile K-1 shares through pointer K-1, and a remote GetM still sends it
  // an Inv and counts its ack
  op(1, 0, MSG_GETS);
  op(7, 0, MSG_GETS);
  count0 = sent(MSG_INV);
  op(REMOTE, 0, MSG_GETM);
  expect_sent(sent(MSG_INV), count0, 2, "Invs for a remote GetM");
  expect_copy(7, 0, COPY_I);
  expect_copy(REMOTE, 0, COPY_M);

  // A remote PutM crosses the forward that makes tile K-1 the owner, and
  // arrives stale
  op(REMOTE, 1, MSG_GETM);
  store(REMOTE, 1);
  stale0 = stale_puts;
  hold_until[REMOTE] = cycle + 400;
  issue(REMOTE, 1, MSG_PUTM);
  op(7, 1, MSG_GETM);
  expect_copy(7, 1, COPY_M);
  wait_done(REMOTE, 1, 3000);
  hold_until[REMOTE] = 0;
  if (stale_puts == stale0) fail("the remote PutM did not cross the forward");
  store(7, 1);
  op(2, 1, MSG_GETS);
  expect_copy(7, 1, COPY_S);

  // Tile K-1's Upgrade is named by its pointer, and invalidates the other
  // socket
  op(REMOTE, 2, MSG_GETS);
  op(7, 2, MSG_GETS);
  count0 = sent(MSG_GRANT);
  op(7, 2, MSG_UPGRADE);
  expect_sent(sent(MSG_GRANT), count0, 1, "Grant to tile K-1");
  expect_copy(REMOTE, 2, COPY_I);

  // The remote Upgrade is named by the bit, and invalidates tile K-1
  op(7, 3, MSG_GETS);
  op(REMOTE, 3, MSG_GETS);
  count0 = sent(MSG_GRANT);
  op(REMOTE, 3, MSG_UPGRADE);
  expect_sent(sent(MSG_GRANT), count0, 1, "Grant to the other socket");
  expect_copy(7, 3, COPY_I);

  // Forwards between the two units of node K-1
  op(REMOTE, 4, MSG_GETM);
  store(REMOTE, 4);
  op(7, 4, MSG_GETS);
  expect_copy(REMOTE, 4, COPY_S);
  op(7, 5, MSG_GETM);
  store(7, 5);
  op(REMOTE, 5, MSG_GETS);
  expect_copy(7, 5, COPY_S);
  op(7, 6, MSG_GETM);
  store(7, 6);
  op(REMOTE, 6, MSG_GETM);
  expect_copy(7, 6, COPY_I);
  store(REMOTE, 6);
  op(7, 6, MSG_GETM);
  expect_copy(REMOTE, 6, COPY_I);

  // A stale remote PutE while tile K-1 owns the line
  op(REMOTE, 7, MSG_GETS);
  hold_until[REMOTE] = cycle + 400;
  issue(REMOTE, 7, MSG_PUTE);
  op(7, 7, MSG_GETM);
  wait_done(REMOTE, 7, 3000);
  hold_until[REMOTE] = 0;
  expect_copy(7, 7, COPY_M);
  store(7, 7);
  op(3, 7, MSG_GETS);
  wait_quiet(2000);
  if (errors_seen.size() != 0) fail("error logged beside tile K-1");
endtask

// At most one open F message to the other socket: forwards, Invs and
// victim recalls of several lines wanted at once
task automatic test_sock_f_limit();
  int unsigned sleeps0;
  sock_setup(12, 16, 4);
  sleeps0 = ev_sleep[4];
  for (int l = 0; l < 6; l++) begin
    op(REMOTE, l, MSG_GETM);
    store(REMOTE, l);
  end
  for (int l = 6; l < 10; l++) begin
    op(l, l, MSG_GETS);
    op(REMOTE, l, MSG_GETS);
  end
  wait_quiet(2000);
  delay_max = 60;
  for (int l = 0; l < 6; l++) issue(l + 1, l, l % 2 ? MSG_GETM : MSG_GETS);
  for (int l = 6; l < 10; l++) issue(l, l, MSG_UPGRADE);
  wait_quiet(20000);
  delay_max = 20;
  if (ev_sleep[4] == sleeps0) fail("no request waited for the open F message");
  for (int l = 0; l < 10; l++) begin
    if (ag[REMOTE][l].copy == COPY_E || ag[REMOTE][l].copy == COPY_M) begin
      fail($sformatf("the other socket still owns %h", lines[l]));
    end
  end
endtask

// Downgrade clean and dirty, stale against a FwdGetM and a FwdGetS, and a
// remote Upgrade after it
task automatic test_sock_downgrade();
  int unsigned mw0;
  int unsigned mr0;
  int unsigned count0;
  int unsigned stale0;
  sock_setup(8, 8, 4);

  // Clean: PutAck, no memory write, then a GetS reads memory and the other
  // socket stays a sharer
  op(REMOTE, 0, MSG_GETS);
  mw0 = sent(MSG_MEMWRITE);
  op(REMOTE, 0, MSG_DOWNGRADE);
  expect_sent(sent(MSG_MEMWRITE), mw0, 0, "MemWrite of a clean Downgrade");
  expect_copy(REMOTE, 0, COPY_S);
  mr0 = sent(MSG_MEMREAD);
  count0 = to_sock(MSG_FWDGETS);
  op(1, 0, MSG_GETS);
  expect_sent(sent(MSG_MEMREAD), mr0, 1, "MemRead after a Downgrade");
  expect_sent(to_sock(MSG_FWDGETS), count0, 0, "FwdGetS after a Downgrade");
  expect_copy(1, 0, COPY_S);
  count0 = sent(MSG_INV);
  op(2, 0, MSG_GETM);
  expect_sent(sent(MSG_INV), count0, 2, "Invs after a Downgrade");
  expect_copy(REMOTE, 0, COPY_I);

  // Dirty: the line goes to memory
  op(REMOTE, 1, MSG_GETM);
  store(REMOTE, 1);
  mw0 = sent(MSG_MEMWRITE);
  op(REMOTE, 1, MSG_DOWNGRADE);
  wait_quiet(2000);
  expect_sent(sent(MSG_MEMWRITE), mw0, 1, "MemWrite of a dirty Downgrade");
  if (mem[1] != gold[1]) fail("dirty Downgrade did not reach memory");
  op(3, 1, MSG_GETS);
  expect_copy(3, 1, COPY_S);

  // Stale: the Downgrade crosses a FwdGetM, and its data is dropped
  op(REMOTE, 2, MSG_GETM);
  store(REMOTE, 2);
  stale0 = stale_puts;
  hold_until[REMOTE] = cycle + 400;
  issue(REMOTE, 2, MSG_DOWNGRADE);
  op(1, 2, MSG_GETM);
  expect_copy(REMOTE, 2, COPY_I);
  mw0 = sent(MSG_MEMWRITE);
  wait_done(REMOTE, 2, 3000);
  hold_until[REMOTE] = 0;
  wait_quiet(2000);
  expect_sent(sent(MSG_MEMWRITE), mw0, 0, "MemWrite of a stale Downgrade");
  if (stale_puts == stale0) fail("the Downgrade did not cross the FwdGetM");

  // Stale against a FwdGetS, which the buffer serves
  op(REMOTE, 3, MSG_GETM);
  store(REMOTE, 3);
  hold_until[REMOTE] = cycle + 400;
  issue(REMOTE, 3, MSG_DOWNGRADE);
  op(1, 3, MSG_GETS);
  wait_done(REMOTE, 3, 3000);
  hold_until[REMOTE] = 0;
  expect_copy(REMOTE, 3, COPY_S);
  op(2, 3, MSG_GETM);
  expect_copy(REMOTE, 3, COPY_I);

  // After a Downgrade the remote Upgrade is named by the bit
  op(REMOTE, 4, MSG_GETS);
  op(REMOTE, 4, MSG_DOWNGRADE);
  op(4, 4, MSG_GETS);
  count0 = sent(MSG_GRANT);
  op(REMOTE, 4, MSG_UPGRADE);
  expect_sent(sent(MSG_GRANT), count0, 1, "Grant after a Downgrade");
  expect_copy(4, 4, COPY_I);

  // A Downgrade that misses is stale
  ag[REMOTE][5].copy = COPY_E;
  op(REMOTE, 5, MSG_DOWNGRADE);
  ag[REMOTE][5].copy = COPY_I;
  wait_quiet(2000);
  if (errors_seen.size() != 0) fail("error logged for Downgrades");
endtask

// The other socket reset and lost its lines: NoCopy for each forward and
// for an owner Recall, and its own requests find it named as owner
task automatic test_sock_nocopy();
  int unsigned mr0;
  sock_setup(8, 12, 4);
  for (int l = 0; l < 8; l++) begin
    op(REMOTE, l, l == 2 ? MSG_GETS : MSG_GETM);
    if (l != 2) store(REMOTE, l);
  end
  op(REMOTE, 8, MSG_GETS);
  op(1, 8, MSG_GETS);
  wait_quiet(2000);
  remote_reset();
  errors_seen.delete();

  // FwdGetS: memory serves the requester, no CopyBack, and the stale
  // remote-socket bit is cleared by the next Inv
  mr0 = sent(MSG_MEMREAD);
  op(1, 0, MSG_GETS);
  expect_sent(sent(MSG_MEMREAD), mr0, 1, "MemRead after NoCopy for FwdGetS");
  expect_copy(1, 0, COPY_S);
  op(2, 0, MSG_GETM);
  expect_copy(1, 0, COPY_I);

  // FwdGetM
  op(1, 1, MSG_GETM);
  expect_copy(1, 1, COPY_M);

  // Owner Recall of an AMO, which then reads memory
  amo_issue(1, 3, AMO_ADD, 1'b1, 6'd0, 64'd3, 1'b0, 1'b0);
  wait_done(1, 3, 5000);

  // FwdReadOnce: memory answers the I/O port
  iop_read(4, 1'b0);
  wait_quiet(3000);

  // Owner Recall of a partial DMA write, which writes its bytes alone
  iop_write(5, 64'h0000_00ff_0000_ff00, 1'b0);
  wait_quiet(3000);

  // A stale sharer bit: the Inv gets its InvAck
  op(2, 8, MSG_GETM);
  expect_copy(1, 8, COPY_I);

  // The other socket's own GetS and GetM find it named as owner
  op(REMOTE, 2, MSG_GETS);
  expect_copy(REMOTE, 2, COPY_E);
  op(REMOTE, 6, MSG_GETM);
  expect_copy(REMOTE, 6, COPY_M);
  store(REMOTE, 6);
  op(3, 6, MSG_GETS);
  wait_quiet(2000);

  if (lost_logged(MSG_NOCOPY) != 5) begin
    fail($sformatf("%0d NoCopy logged as lines lost, expected 5", lost_logged(MSG_NOCOPY)));
  end
  if (lost_logged(MSG_GETS) != 1 || lost_logged(MSG_GETM) != 1) begin
    fail("the other socket's requests for its own lost lines were not logged");
  end
  if (errors_seen.size() != 7) fail($sformatf("%0d errors logged, expected 7", errors_seen.size()));
  errors_seen.delete();
endtask

// Victims that the other socket owned before its reset: owner Recall
// answered by NoCopy, counted as RecallAck
task automatic test_sock_nocopy_victim();
  sock_setup(8, 24, 1);
  for (int l = 0; l < 16; l++) begin
    op(REMOTE, l, MSG_GETM);
    store(REMOTE, l);
  end
  wait_quiet(2000);
  remote_reset();
  errors_seen.delete();
  for (int l = 16; l < 24; l++) op(l % 8, l, MSG_GETS);
  wait_quiet(5000);
  if (lost_logged(MSG_NOCOPY) != 8) begin
    fail($sformatf("%0d victims logged as lost, expected 8", lost_logged(MSG_NOCOPY)));
  end
  // The lines come back from memory
  for (int l = 0; l < 8; l++) op(l % 8, l, MSG_GETS);
  errors_seen.delete();
endtask

// Coarse entries that include the other socket
task automatic test_sock_coarse();
  int unsigned count0;
  sock_setup(12, 8, 4);

  // An agent's GetM invalidates every live node of the groups and the
  // other socket
  for (int n = 0; n < 6; n++) op(n, 0, MSG_GETS);
  op(REMOTE, 0, MSG_GETS);
  count0 = to_sock(MSG_INV);
  op(9, 0, MSG_GETM);
  expect_sent(to_sock(MSG_INV), count0, 1, "Inv to the other socket from a coarse entry");
  expect_copy(REMOTE, 0, COPY_I);

  // A remote GetM sends no Inv to the other socket and spares no agent
  for (int n = 2; n < 8; n++) op(n, 1, MSG_GETS);
  op(REMOTE, 1, MSG_GETS);
  count0 = to_sock(MSG_INV);
  op(REMOTE, 1, MSG_GETM);
  expect_sent(to_sock(MSG_INV), count0, 0, "Inv to the requesting socket");
  expect_copy(7, 1, COPY_I);
  expect_copy(REMOTE, 1, COPY_M);

  // A remote Upgrade to a coarse entry with the bit gets a Grant
  for (int n = 0; n < 6; n++) op(n, 2, MSG_GETS);
  op(REMOTE, 2, MSG_GETS);
  count0 = sent(MSG_GRANT);
  op(REMOTE, 2, MSG_UPGRADE);
  expect_sent(sent(MSG_GRANT), count0, 1, "Grant for a remote Upgrade of a coarse entry");

  // An AMO and a DMA write recall the coarse groups and the other socket
  for (int n = 0; n < 6; n++) op(n, 3, MSG_GETS);
  op(REMOTE, 3, MSG_GETS);
  amo_issue(2, 3, AMO_OR, 1'b1, 6'd16, 64'hf0, 1'b0, 1'b0);
  wait_done(2, 3, 5000);
  expect_copy(REMOTE, 3, COPY_I);
  for (int n = 4; n < 10; n++) op(n, 4, MSG_GETS);
  op(REMOTE, 4, MSG_GETS);
  iop_write(4, '1, 1'b0);
  wait_quiet(3000);
  expect_copy(REMOTE, 4, COPY_I);

  // The other socket alone as sharer, then agents up to a coarse entry
  op(REMOTE, 5, MSG_GETS);
  op(REMOTE, 5, MSG_DOWNGRADE);
  for (int n = 0; n < 6; n++) op(n, 5, MSG_GETS);
  count0 = sent(MSG_INV);
  op(11, 5, MSG_GETM);
  expect_copy(REMOTE, 5, COPY_I);
  if (sent(MSG_INV) - count0 < 7) fail("coarse GetM after a Downgrade sent too few Invs");
  wait_quiet(2000);
  if (errors_seen.size() != 0) fail("error logged for coarse entries");
endtask

// Tests of the home slice testbench, chosen with +TEST=name.

// Directed helpers
task automatic wait_done(input int n, input int l, input longint limit);
  longint start;
  start = cycle;
  while (ag[n][l].pend != PEND_NONE || ag[n][l].wb != WB_NONE) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      $fatal(1, "node %0d line %h: request not complete after %0d cycles", n, lines[l], limit);
    end
  end
endtask

task automatic op(input int n, input int l, input cz_msg_e msg);
  issue(n, l, msg);
  wait_done(n, l, 5000);
endtask

task automatic store(input int n, input int l);
  if (ag[n][l].copy != COPY_E && ag[n][l].copy != COPY_M) begin
    fail($sformatf("node %0d stores to %h without ownership", n, lines[l]));
  end
  ag[n][l].copy = COPY_M;
  gold[l]++;
  ag[n][l].val = gold[l];
endtask

function automatic void expect_copy(input int n, input int l, input copy_e want);
  if (ag[n][l].copy != want) begin
    fail($sformatf("node %0d line %h: copy %s, expected %s", n, lines[l], ag[n][l].copy.name(),
                   want.name()));
  end
endfunction

// Count of messages of one type seen leaving home
int unsigned sent_count[cz_msg_e];

always @(posedge clk) begin
  if (rst_n && txf_valid && txf_ready && txf_flit.head) begin
    cz_hdr_t h;
    h = cz_hdr_t'(txf_flit.payload);
    sent_count[h.msg] = sent_count.exists(h.msg) ? sent_count[h.msg] + 1 : 1;
  end
  if (rst_n && txr_valid && txr_ready && txr_flit.head) begin
    cz_hdr_t h;
    h = cz_hdr_t'(txr_flit.payload);
    sent_count[h.msg] = sent_count.exists(h.msg) ? sent_count[h.msg] + 1 : 1;
  end
end

function automatic int unsigned sent(input cz_msg_e msg);
  return sent_count.exists(msg) ? sent_count[msg] : 0;
endfunction

function automatic void use_nodes(input int unsigned count);
  nodes.delete();
  for (int n = 0; n < int'(count); n++) nodes.push_back(cz_node_t'(n));
endfunction

function automatic void use_lines(input int unsigned count, input int unsigned sets);
  lines.delete();
  line_index.delete();
  for (int l = 0; l < int'(count); l++) add_line(line_in_set(l % sets, l));
endfunction

// Every row of the transaction table
task automatic test_txn();
  int l;
  int unsigned count0;
  use_nodes(12);
  use_lines(16, 4);
  l = 0;

  // GetS miss: E from memory
  op(1, l, MSG_GETS);
  expect_copy(1, l, COPY_E);

  // GetS on an owner: forward, CopyBack, both S
  store(1, l);
  op(2, l, MSG_GETS);
  expect_copy(1, l, COPY_S);
  expect_copy(2, l, COPY_S);

  // GetS on S: S from memory
  count0 = sent(MSG_MEMREAD);
  op(3, l, MSG_GETS);
  expect_copy(3, l, COPY_S);
  if (sent(MSG_MEMREAD) != count0 + 1) fail("GetS on S did not read memory");

  // Upgrade named by a pointer: Grant, Inv to the others
  count0 = sent(MSG_GRANT);
  op(2, l, MSG_UPGRADE);
  expect_copy(2, l, COPY_M);
  expect_copy(1, l, COPY_I);
  expect_copy(3, l, COPY_I);
  if (sent(MSG_GRANT) != count0 + 1) fail("Upgrade named by a pointer did not get a Grant");

  // GetM on an owner: forward
  store(2, l);
  op(4, l, MSG_GETM);
  expect_copy(4, l, COPY_M);
  expect_copy(2, l, COPY_I);

  // PutM from the owner: PutAck and MemWrite
  store(4, l);
  count0 = sent(MSG_MEMWRITE);
  op(4, l, MSG_PUTM);
  if (sent(MSG_MEMWRITE) != count0 + 1) fail("PutM did not write memory");

  // GetM on I after the write: memory holds the latest data
  op(5, l, MSG_GETM);
  expect_copy(5, l, COPY_M);

  // PutE from the owner, then GetS gets E from memory
  l = 1;
  op(6, l, MSG_GETS);
  expect_copy(6, l, COPY_E);
  count0 = sent(MSG_MEMWRITE);
  op(6, l, MSG_PUTE);
  if (sent(MSG_MEMWRITE) != count0) fail("PutE wrote memory");
  op(7, l, MSG_GETS);
  expect_copy(7, l, COPY_E);

  // GetM on S with sharers: Inv to each, exact count
  op(8, l, MSG_GETS);
  op(9, l, MSG_GETS);
  op(10, l, MSG_GETM);
  expect_copy(10, l, COPY_M);
  foreach (nodes[i]) if (nodes[i] != 10) expect_copy(nodes[i], l, COPY_I);

  // Upgrade by a node no pointer names: handled as GetM
  l = 2;
  op(1, l, MSG_GETS);
  op(2, l, MSG_GETS);
  ag[2][l].copy = COPY_I;
  op(3, l, MSG_GETS);
  ag[2][l].copy = COPY_S;
  wait_quiet(2000);
  op(1, l, MSG_UPGRADE);
  expect_copy(1, l, COPY_M);

  // Pointer overflow to coarse, then GetM invalidates every live node
  l = 3;
  for (int n = 0; n < 6; n++) op(cz_node_t'(n), l, MSG_GETS);
  count0 = sent(MSG_INV);
  op(7, l, MSG_GETM);
  expect_copy(7, l, COPY_M);
  if (sent(MSG_INV) - count0 < 6) fail("coarse GetM sent too few Invs");

  // Upgrade to a coarse entry gets data
  for (int n = 0; n < 6; n++) op(cz_node_t'(n), l, MSG_GETS);
  op(2, l, MSG_UPGRADE);
  expect_copy(2, l, COPY_M);
  wait_quiet(2000);
endtask

// Races of the specification
task automatic test_races();
  int l;
  use_nodes(8);
  use_lines(8, 2);

  // PutM crossing a forwarded GetM: the Put is held in the network
  l = 0;
  op(1, l, MSG_GETM);
  store(1, l);
  hold_until[1] = cycle + 400;
  issue(1, l, MSG_PUTM);
  op(2, l, MSG_GETM);
  expect_copy(2, l, COPY_M);
  wait_done(1, l, 2000);
  hold_until[1] = 0;
  if (stale_puts == 0) fail("the PutM did not cross the forward");

  // PutE crossing a forwarded GetS
  l = 1;
  op(3, l, MSG_GETS);
  hold_until[3] = cycle + 400;
  issue(3, l, MSG_PUTE);
  op(4, l, MSG_GETS);
  expect_copy(4, l, COPY_S);
  wait_done(3, l, 2000);
  hold_until[3] = 0;

  // Upgrade meeting an Inv: the Upgrade ends with data
  l = 2;
  op(1, l, MSG_GETS);
  op(2, l, MSG_GETS);
  hold_until[1] = cycle + 400;
  issue(1, l, MSG_UPGRADE);
  op(3, l, MSG_GETM);
  store(3, l);
  wait_done(1, l, 2000);
  hold_until[1] = 0;
  expect_copy(1, l, COPY_M);
  expect_copy(3, l, COPY_I);

  // Two Upgrades on one line
  l = 3;
  op(4, l, MSG_GETS);
  op(5, l, MSG_GETS);
  issue(4, l, MSG_UPGRADE);
  issue(5, l, MSG_UPGRADE);
  wait_done(4, l, 3000);
  wait_done(5, l, 3000);

  // Many requests of every kind to one line at once
  l = 4;
  for (int round = 0; round < 20; round++) begin
    foreach (nodes[i]) begin
      agent_line_t a;
      a = ag[nodes[i]][l];
      if (a.pend == PEND_NONE && a.wb == WB_NONE) begin
        if (a.copy == COPY_I) issue(nodes[i], l, chance(50) ? MSG_GETS : MSG_GETM);
        else if (a.copy == COPY_S) issue(nodes[i], l, MSG_UPGRADE);
        else if (a.copy == COPY_E) issue(nodes[i], l, MSG_PUTE);
        else issue(nodes[i], l, MSG_PUTM);
      end
    end
    repeat (rand_range(1, 40)) @(posedge clk);
  end
  wait_quiet(20000);
endtask

// Directory victims in a small directory: a set fills and every miss
// takes a victim, which is recalled from its owner or sharers
task automatic test_victims();
  int unsigned count0;
  use_nodes(8);
  use_lines(40, 1);
  // Fill the set with owned, shared and coarse lines
  for (int l = 0; l < 16; l++) begin
    op(cz_node_t'(l % 8), l, l % 3 == 0 ? MSG_GETM : MSG_GETS);
    if (l % 3 == 0) store(cz_node_t'(l % 8), l);
    if (l % 4 == 1) begin
      for (int n = 0; n < 6; n++) op(cz_node_t'(n), l, MSG_GETS);
    end
  end
  count0 = sent(MSG_RECALL);
  for (int l = 16; l < 40; l++) op(cz_node_t'(l % 8), l, MSG_GETS);
  if (sent(MSG_RECALL) == count0) fail("no victim was recalled");
  wait_quiet(5000);

  // A victim whose sharer has an Upgrade in flight: the Upgrade is served
  // as GetM from memory after the recall
  op(1, 20, MSG_GETS);
  op(2, 20, MSG_GETS);
  hold_until[1] = cycle + 600;
  issue(1, 20, MSG_UPGRADE);
  for (int l = 21; l < 40; l++) begin
    if (ag[3][l].copy == COPY_I && ag[3][l].pend == PEND_NONE) issue(3, l, MSG_GETS);
  end
  wait_done(1, 20, 5000);
  hold_until[1] = 0;
  expect_copy(1, 20, COPY_M);
  wait_quiet(5000);
endtask

// Design review case: a request meets the victim that the request just
// ahead of it chose, back to back at the input
task automatic test_victim_b2b();
  use_nodes(8);
  use_lines(34, 1);
  gap_pct = 0;
  for (int rep = 0; rep < 8; rep++) begin
    // Fill the set with lines held in S, nothing busy
    for (int l = 0; l < 16; l++) begin
      if (ag[0][l].copy == COPY_I) op(0, l, MSG_GETS);
    end
    wait_quiet(2000);
    // A miss picks a victim among the 16; a GetM to each of them follows
    // at once from other nodes, so one of them meets the fresh victim
    hold_until[1] = cycle + 30;
    for (int n = 2; n < 8; n++) hold_until[n] = cycle + 30;
    issue(1, 16 + rep * 2, MSG_GETS);
    for (int n = 2; n < 8; n++) issue(cz_node_t'(n), (rep * 6 + n) % 16, MSG_GETM);
    for (int n = 1; n < 8; n++) hold_until[n] = 0;
    wait_quiet(5000);
  end
endtask

// Intake rule: more requests than trackers, all on one line, then on one
// set with every way busy
task automatic test_trackers();
  use_nodes(48);
  use_lines(40, 1);
  delay_max = 60;
  foreach (nodes[i]) issue(nodes[i], 0, i % 2 ? MSG_GETM : MSG_GETS);
  wait_quiet(50000);
  // 40 lines of one set at once: ways run out and misses wait for them
  foreach (nodes[i]) issue(nodes[i], i % 40, MSG_GETS);
  wait_quiet(50000);
  delay_max = 20;
endtask

// Line buffers: PutMs and CopyBacks at once, with memory acks slow
task automatic test_buffers();
  use_nodes(16);
  use_lines(32, 8);
  for (int l = 0; l < 32; l++) begin
    op(cz_node_t'(l % 16), l, MSG_GETM);
    store(cz_node_t'(l % 16), l);
  end
  delay_max = 150;
  for (int l = 0; l < 32; l++) begin
    if (l % 2 == 0) issue(cz_node_t'(l % 16), l, MSG_PUTM);
    else issue(cz_node_t'((l + 1) % 16), l, MSG_GETS);
  end
  wait_quiet(50000);
  delay_max = 20;
endtask

// Directory hit latency at zero load: from the head offered at the input
// to the first flit of the first message home sends
longint lat_start;
longint lat_worst;
logic   lat_armed;

always @(posedge clk) begin
  if (rst_n && lat_armed && rxq_valid && rxq_flit.head && lat_start < 0) lat_start = cycle;
  if (rst_n && lat_armed && lat_start >= 0 && (txf_valid || txr_valid)) begin
    if (cycle - lat_start > lat_worst) lat_worst = cycle - lat_start;
    lat_armed = 1'b0;
  end
end

task automatic measure(input cz_node_t n, input int l, input cz_msg_e msg, input string what);
  wait_quiet(2000);
  lat_start = -1;
  lat_worst = 0;
  lat_armed = 1'b1;
  op(n, l, msg);
  $display("latency %s: %0d cycles from the head at the input to the first message", what,
           lat_worst);
  if (lat_worst > 5) fail($sformatf("%s took %0d cycles, more than 5", what, lat_worst));
endtask

task automatic test_latency();
  use_nodes(8);
  use_lines(8, 4);
  gap_pct = 0;
  ready_pct = 100;
  sink_ready_pct = 100;
  measure(1, 0, MSG_GETS, "miss GetS");
  measure(2, 1, MSG_GETS, "miss GetS");
  measure(3, 1, MSG_GETS, "hit GetS on owner");
  measure(4, 1, MSG_GETS, "hit GetS on S");
  measure(4, 1, MSG_UPGRADE, "hit Upgrade");
  measure(5, 1, MSG_GETM, "hit GetM on owner");
endtask

// Accepted request rate with requests waiting back to back at the input
task automatic rate(input string what, input int unsigned count, input int unsigned sets_used,
                    input int unsigned set_stride, input real floor);
  longint first;
  longint last;
  int unsigned taken;
  apply_reset(2);
  wait_init();
  use_nodes(40);
  lines.delete();
  line_index.delete();
  for (int l = 0; l < int'(count); l++) add_line(line_in_set((l % sets_used) * set_stride, l));
  wait_quiet(5000);
  gap_pct = 0;
  delay_max = 3;
  ready_pct = 100;
  sink_ready_pct = 100;
  in_order = 1'b1;
  for (int l = 0; l < int'(count); l++) begin
    msg_c m;
    cz_hdr_t h;
    h = hdr_of(MSG_GETS, HOME, cz_node_t'(l % 40), lines[l]);
    ag[l%40][l].pend = PEND_GETS;
    ag[l%40][l].since = cycle;
    outstanding[l%40]++;
    ops_issued++;
    m = new(h, '0, cycle + 2);
    u_q.post(m);
  end
  first = -1;
  taken = 0;
  while (taken < count) begin
    @(posedge clk);
    if (rxq_valid && rxq_ready && rxq_flit.head) begin
      if (first < 0) first = cycle;
      last = cycle;
      taken++;
    end
  end
  $display("rate %s: %0d requests in %0d cycles, %0.2f per cycle", what, count,
           last - first + 1, real'(count) / real'(last - first + 1));
  if (real'(count) / real'(last - first + 1) < floor) begin
    fail($sformatf("rate %s below %0.2f", what, floor));
  end
  in_order = 1'b0;
  wait_quiet(20000);
endtask

task automatic test_rate();
  rate("alternating banks", 128, 64, 1, 0.9);
  rate("one bank", 128, 32, 2, 0.45);
  rate("one set", 16, 1, 1, 0.45);
endtask

// SECDED: a single error once, a stuck bit, and a double error
localparam int unsigned TAG_BITS = LINE_W - SET_W;
localparam int unsigned ENTRY_BITS = TAG_BITS + 3 + SHARER_W + ECC_W;

function automatic void flip(input int unsigned set, input int unsigned way, input int unsigned bit_pos);
  int unsigned pos;
  pos = way * ENTRY_BITS + bit_pos;
  if (set % 2 == 0) begin
    u_dut.u_pipe.u_dir.g_bank[0].u_ram.flip_bit(set / 2, pos);
  end else begin
    u_dut.u_pipe.u_dir.g_bank[1].u_ram.flip_bit(set / 2, pos);
  end
endfunction

task automatic test_ecc();
  int unsigned sbe0;
  use_nodes(8);
  use_lines(24, 2);
  for (int l = 0; l < 8; l++) op(cz_node_t'(l), l, MSG_GETS);
  wait_quiet(2000);

  // Single error once, in a way that holds a line
  sbe0 = sbe_seen;
  for (int w = 0; w < 16; w++) flip(0, w, (w * 7) % ENTRY_BITS);
  op(2, 0, MSG_GETS);
  if (sbe_seen == sbe0) fail("single error not reported");
  for (int l = 0; l < 8; l++) op(cz_node_t'((l + 3) % 8), l, MSG_GETS);

  // Stuck bit on the read port of bank 1: every read of the bank corrects
  // it, and requests still complete
  sbe0 = sbe_seen;
  force u_dut.u_pipe.u_dir.g_bank[1].u_ram.o_rdata[5] = 1'b1;
  for (int l = 1; l < 24; l += 2) op(cz_node_t'(l % 8), l, MSG_GETS);
  release u_dut.u_pipe.u_dir.g_bank[1].u_ram.o_rdata[5];
  if (sbe_seen - sbe0 < 4) fail("stuck bit not corrected on every read");
  wait_quiet(2000);
  if (errors_seen.size() != 0) fail("error logged for single errors");
endtask

task automatic test_dbe();
  int unsigned fills0;
  use_nodes(8);
  use_lines(24, 2);
  for (int l = 0; l < 8; l += 2) op(cz_node_t'(l), l, MSG_GETS);
  wait_quiet(2000);
  flip(0, 3, 1);
  flip(0, 3, 9);
  // A miss in the set sees the double error, retires the way, and gets
  // an error fill; so does every later miss there, while hits are served
  fills0 = err_fills;
  op(1, 10, MSG_GETS);
  if (errors_seen.size() == 0 || errors_seen[0].code != ERR_DIR_DBE) fail("double error not logged");
  op(2, 12, MSG_GETM);
  if (err_fills - fills0 < 2) fail("misses in a set with a retired way did not get error fills");
  op(3, 0, MSG_GETS);
  wait_quiet(2000);
endtask

// Reset in the middle of traffic, then a request in the first cycle after
// the init sweep
task automatic test_reset();
  for (int r = 0; r < 3; r++) begin
    traffic_on = 1'b1;
    repeat (rand_range(300, 1500)) @(posedge clk);
    traffic_on = 1'b0;
    apply_reset(rand_range(1, 4));
    foreach (lines[l]) gold[l] = mem[l];
    ops_issued = 0;
    ops_done = 0;
    // A request waits at the input from the first cycle, and is taken in
    // the first cycle after the init sweep
    issue(1, 0, MSG_GETS);
    while (!(rxq_valid && rxq_ready)) begin
      @(negedge clk);
      if (rxq_ready && !u_dut.u_pipe.o_ready) fail("request taken during the init sweep");
      if (u_dut.u_pipe.o_ready && rxq_valid && !rxq_ready) fail("request not taken after the sweep");
    end
    wait_done(1, 0, 2000);
  end
  traffic_on = 1'b1;
  while (ops_issued < num_ops) @(posedge clk);
  traffic_on = 1'b0;
  wait_quiet(50000);
endtask

// Stray messages: logged and dropped
task automatic test_stray();
  msg_c m;
  cz_hdr_t h;
  int unsigned count0;
  int busy_trk;
  int unsigned strays;
  use_nodes(4);
  use_lines(4, 4);
  // AMO and DMA requests are strays only in a build without their unit.
  // Responses on the request stream are strays in every build.
  strays = 2;
`ifdef CZ_NO_AMO
  h = hdr_of(MSG_AMO, HOME, 1, lines[0]);
  m = new(h, '0, cycle + 1);
  u_q.post(m);
  strays++;
`endif
`ifdef CZ_NO_IOP
  h = hdr_of(MSG_WRITELINE, HOME, 1, lines[1]);
  m = new(h, line_data(lines[1], 7), cycle + 1);
  u_q.post(m);
  h = hdr_of(MSG_WRITEPARTIAL, HOME, 0, lines[3]);
  h.partial = 1'b1;
  m = new(h, line_data(lines[3], 7), cycle + 1);
  m.mask = 64'hff;
  u_q.post(m);
  h = hdr_of(MSG_READONCE, HOME, 0, lines[1]);
  m = new(h, '0, cycle + 1);
  u_q.post(m);
  strays += 3;
`endif
  h = hdr_of(MSG_INVACK, HOME, 1, lines[0]);
  m = new(h, '0, cycle + 1);
  u_q.post(m);
  h = hdr_of(MSG_COPYBACK, HOME, 1, lines[1]);
  m = new(h, line_data(lines[1], 7), cycle + 1);
  u_q.post(m);
  strays += 2;
  h = hdr_of(MSG_UNBLOCK, HOME, 2, lines[2]);
  h.trk = 5;
  h.dunit = UNIT_HOME;
  m = new(h, '0, cycle + 1);
  u_r.post(m);
  h = hdr_of(MSG_COPYBACK, HOME, 2, lines[2]);
  h.dunit = UNIT_HOME;
  m = new(h, line_data(lines[2], 3), cycle + 1);
  u_r.post(m);
  repeat (100) @(posedge clk);
  if (errors_seen.size() != strays) begin
    fail($sformatf("%0d errors logged for %0d strays", errors_seen.size(), strays));
  end
  foreach (errors_seen[i]) if (errors_seen[i].code != ERR_UNEXPECTED) fail("stray logged with a wrong code");
  op(1, 0, MSG_GETS);
  errors_seen.delete();

  // An Unblock from a node other than the requester, while the tracker
  // waits for the real one
  delay_max = 1;
  issue(2, 1, MSG_GETS);
  delay_max = 80;
  repeat (12) @(posedge clk);
  busy_trk = -1;
  for (int t = 0; t < int'(HOME_TRACKERS); t++) begin
    if (u_dut.u_trk.trk_r[t].state == cz_home_pkg::TRK_BUSY
        && u_dut.u_trk.trk_r[t].req.line == lines[1]) begin
      busy_trk = t;
    end
  end
  if (busy_trk < 0) fail("no tracker busy with the GetS");
  h = hdr_of(MSG_UNBLOCK, HOME, 3, lines[1]);
  h.trk = TRK_W'(busy_trk);
  h.dunit = UNIT_HOME;
  m = new(h, '0, cycle + 1);
  u_r.post(m);
  wait_done(2, 1, 2000);
  delay_max = 20;
  wait_quiet(2000);
  if (errors_seen.size() != 1 || errors_seen[0].code != ERR_UNEXPECTED
      || errors_seen[0].msg != MSG_UNBLOCK) begin
    fail("Unblock from the wrong node not logged");
  end
  errors_seen.delete();

  // A GetS and a GetM from the owner itself: error fill, logged, entry
  // unchanged, so the next GetS is still forwarded to that owner
  op(1, 2, MSG_GETM);
  store(1, 2);
  op(1, 2, MSG_GETS);
  if (!ag[1][2].derr) fail("GetS from the owner got no error fill");
  ag[1][2].copy = COPY_M;
  op(1, 2, MSG_GETM);
  if (!ag[1][2].derr) fail("GetM from the owner got no error fill");
  ag[1][2].copy = COPY_M;
  ag[1][2].val = gold[2];
  if (errors_seen.size() != 2 || errors_seen[0].code != ERR_UNEXPECTED
      || errors_seen[0].line != lines[2]) begin
    fail("request from the owner not logged");
  end
  count0 = sent(MSG_FWDGETS);
  op(3, 2, MSG_GETS);
  if (sent(MSG_FWDGETS) != count0 + 1) fail("entry changed by the owner's request");
  expect_copy(1, 2, COPY_S);
  expect_copy(3, 2, COPY_S);
  errors_seen.delete();
endtask

// Random traffic with the protocol checker
task automatic test_random();
  traffic_on = 1'b1;
  while (ops_issued < num_ops) @(posedge clk);
  traffic_on = 1'b0;
  wait_quiet(50000);
endtask

`include "tb_home_amo.svh"
`include "tb_home_cex.svh"
`include "tb_home_sock.svh"

task automatic tb_home_tests();
  wait_init();
  case (test_name)
    "amo": test_amo();
    "amo_err": test_amo_err();
    "amo_parallel": test_amo_parallel();
    "amo_revisit": test_amo_revisit();
    "dma_read": test_dma_read();
    "dma_write": test_dma_write();
    "dma_amo_buffers": test_dma_amo_buffers();
    "dbe_dma": test_dbe_dma();
    "owner_ack": test_owner_ack();
    "amo_same_line": test_amo_same_line();
    "txn": test_txn();
    "races": test_races();
    "victims": test_victims();
    "victim_b2b": test_victim_b2b();
    "trackers": test_trackers();
    "buffers": test_buffers();
    "latency": test_latency();
    "rate": test_rate();
    "ecc": test_ecc();
    "dbe": test_dbe();
    "reset": test_reset();
    "stray": test_stray();
    "pute_waits_memack": test_pute_waits_memack();
    "copyback_unwaited": test_copyback_unwaited();
    "dead_tile_ack": test_dead_tile_ack();
    "coarse_upgrade_grant": test_coarse_upgrade_grant();
    "put_miss_allocates": test_put_miss_allocates();
    "held_row_replay": test_held_row_replay();
    "amo_dirty_owner": test_amo_dirty_owner();
    "partial_dirty_owner": test_partial_dirty_owner();
    "sock_txn": test_sock_txn();
    "sock_tile_k1": test_sock_tile_k1();
    "sock_f_limit": test_sock_f_limit();
    "sock_downgrade": test_sock_downgrade();
    "sock_nocopy": test_sock_nocopy();
    "sock_nocopy_victim": test_sock_nocopy_victim();
    "sock_coarse": test_sock_coarse();
    "match_retiring_tracker", "match_self_reuse", "victim_same_cycle", "intake_one_free":
      test_pipe_race(test_name);
    default: test_random();
  endcase
endtask

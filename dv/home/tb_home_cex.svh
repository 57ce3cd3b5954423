// Directed tests of the protocol's counterexamples, one per row of the
// "Counterexamples" table. Included in tb_home_tests.svh.

// Tracker and pipeline watch
bit pipe_checks;
int unsigned cv_match_retire;
int unsigned cv_match_retire_low;
int unsigned cv_new_behind_victim;
int unsigned cv_pipe_victim_match;
int unsigned cv_one_free_wait;
int unsigned cv_one_free_victim;
bit replay_due;
int unsigned replay_trk;

// Class R arrivals at home per line, by cycle
longint unblock_at[cz_line_t];
longint copyback_at[cz_line_t];

always @(posedge clk) begin
  if (rst_n && rxr_valid && rxr_ready && rxr_flit.head) begin
    cz_hdr_t h;
    h = cz_hdr_t'(rxr_flit.payload);
    if (h.msg == MSG_UNBLOCK) unblock_at[h.line] = cycle;
    if (h.msg == MSG_COPYBACK) copyback_at[h.line] = cycle;
  end
end

always @(posedge clk) begin
  if (rst_n && pipe_checks) begin
    // A request whose match names a retiring tracker has been allocated a
    // tracker last cycle, which must now be on its way to replay
    if (replay_due && u_dut.u_trk.trk_r[replay_trk].state == cz_home_pkg::TRK_SLEEP) begin
      fail($sformatf("tracker %0d sleeps behind a tracker that retired", replay_trk));
    end
    replay_due = 1'b0;

    if (u_dut.u_trk.i_new_valid) begin
      if (u_dut.u_trk.avail < 2) fail("request taken with fewer than two trackers free");
      if (u_dut.u_trk.cam_hit[u_dut.u_trk.low_free]) begin
        fail("request allocated the tracker it matched");
      end
      if ((u_dut.u_trk.cam_hit & u_dut.u_trk.retire) != 0) begin
        cv_match_retire++;
        replay_due = 1'b1;
        replay_trk = u_dut.u_trk.low_free;
        // Counting retiring trackers as free would have handed the request
        // the very tracker it matched
        if (u_dut.u_trk.cam_idx < u_dut.u_trk.low_free) cv_match_retire_low++;
      end
      if (u_dut.u_trk.new_behind_victim) begin
        cv_new_behind_victim++;
        if (!u_dut.u_trk.o_new_sleep) fail("request for a fresh victim's line did not sleep");
      end
    end
    if (u_dut.u_pipe.o_victim_seen) cv_pipe_victim_match++;
    if (rxq_valid && rxq_flit.head && !rxq_ready && u_dut.u_trk.avail == 1) cv_one_free_wait++;
    if (u_dut.u_trk.s5_victim && u_dut.u_trk.avail == 1) cv_one_free_victim++;

    // One transaction per line
    for (int i = 0; i < int'(HOME_TRACKERS); i++) begin
      for (int j = i + 1; j < int'(HOME_TRACKERS); j++) begin
        if (u_dut.u_trk.trk_r[i].state == cz_home_pkg::TRK_BUSY
            && u_dut.u_trk.trk_r[j].state == cz_home_pkg::TRK_BUSY
            && u_dut.u_trk.trk_r[i].req.line == u_dut.u_trk.trk_r[j].req.line) begin
          fail($sformatf("trackers %0d and %0d both busy with line %h", i, j,
                         u_dut.u_trk.trk_r[i].req.line));
        end
      end
    end
  end
end

function automatic int unsigned copies(input int l, input copy_e kind);
  int unsigned count;
  count = 0;
  foreach (nodes[i]) if (ag[nodes[i]][l].copy == kind) count++;
  return count;
endfunction

// PutE from the owner retires on its PutAck, with no memory write to wait for
task automatic test_pute_waits_memack();
  int unsigned writes0;
  int unsigned acks0;
  int unsigned stale0;
  use_nodes(8);
  use_lines(8, 4);
  for (int l = 0; l < 4; l++) begin
    op(cz_node_t'(l + 1), l, MSG_GETS);
    expect_copy(cz_node_t'(l + 1), l, COPY_E);
    writes0 = sent(MSG_MEMWRITE);
    acks0 = sent(MSG_PUTACK);
    stale0 = stale_puts;
    op(cz_node_t'(l + 1), l, MSG_PUTE);
    if (sent(MSG_PUTACK) != acks0 + 1) fail("PutE not answered with one PutAck");
    if (stale_puts != stale0) fail("PutE from the owner answered as a stale Put");
    if (sent(MSG_MEMWRITE) != writes0) fail("PutE wrote memory");
    wait_quiet(500);
    if (u_dut.u_trk.o_free_count != HOME_TRACKERS) fail("PutE tracker did not retire");
    op(cz_node_t'(l + 2), l, MSG_GETS);
    expect_copy(cz_node_t'(l + 2), l, COPY_E);
  end
endtask

// A FwdGetS transaction whose CopyBack reaches home long after the Unblock
task automatic test_copyback_unwaited();
  int busy;
  use_nodes(8);
  use_lines(8, 4);
  for (int dirty = 0; dirty < 2; dirty++) begin
    int l;
    l = dirty;
    op(1, l, MSG_GETS);
    if (dirty != 0) store(1, l);
    copyback_hold = cycle + 400;
    unblock_at.delete();
    copyback_at.delete();
    issue(2, l, MSG_GETS);
    wait_done(2, l, 2000);
    while (!unblock_at.exists(lines[l])) @(posedge clk);
    repeat (20) @(posedge clk);
    if (copyback_at.exists(lines[l])) fail("CopyBack reached home before the test held it");
    busy = 0;
    for (int t = 0; t < int'(HOME_TRACKERS); t++) begin
      if (u_dut.u_trk.trk_r[t].state == cz_home_pkg::TRK_BUSY
          && u_dut.u_trk.trk_r[t].req.line == lines[l]) begin
        busy++;
      end
    end
    if (busy != 1) fail("line freed after Unblock while its CopyBack was outstanding");
    wait_quiet(3000);
    if (!copyback_at.exists(lines[l]) || copyback_at[lines[l]] <= unblock_at[lines[l]]) begin
      fail("CopyBack did not arrive after the Unblock");
    end
    if (errors_seen.size() != 0) fail("late CopyBack logged as unexpected");
    if (mem[l] != gold[l]) fail("memory not current after the CopyBack");
    expect_copy(1, l, COPY_S);
    expect_copy(2, l, COPY_S);
    op(3, l, MSG_GETS);
    if (ag[3][l].val != gold[l]) fail("GetS after the CopyBack read a stale line");
  end
  copyback_hold = 0;
endtask

// Coarse entry whose set groups hold a dead node (node 3, from +DEAD): the
// GetM counts and invalidates only live nodes
task automatic test_dead_tile_ack();
  int unsigned invs0;
  if (live[3]) fail("node 3 is not dead in this run");
  nodes.delete();
  for (int n = 0; n < 8; n++) if (n != 3) nodes.push_back(cz_node_t'(n));
  use_lines(8, 4);
  for (int l = 0; l < 2; l++) begin
    op(0, l, MSG_GETS);
    op(2, l, MSG_GETS);
    op(4, l, MSG_GETS);
    op(5, l, MSG_GETS);
    op(6, l, MSG_GETS);
    if (copies(l, COPY_S) != 5) fail("five sharers expected before the GetM");
    invs0 = sent(MSG_INV);
    // Groups 0 and 1 less the requester and the dead node: 0, 2, 4, 5, 6, 7
    op(1, l, MSG_GETM);
    if (sent(MSG_INV) != invs0 + 6) begin
      fail($sformatf("GetM on a coarse entry sent %0d Invs, expected 6", sent(MSG_INV) - invs0));
    end
    expect_copy(1, l, COPY_M);
    if (copies(l, COPY_S) != 0) fail("a sharer kept its copy");
  end
endtask

// Node 0's Upgrade waits while node 2's is served and a later GetS makes
// the entry coarse with node 0's group set: node 0 must get Data, not Grant
task automatic test_coarse_upgrade_grant();
  int unsigned grants0;
  int unsigned data0;
  longint release_at;
  use_nodes(8);
  use_lines(8, 4);
  for (int l = 0; l < 2; l++) begin
    op(0, l, MSG_GETS);
    op(2, l, MSG_GETS);
    op(4, l, MSG_GETS);
    op(5, l, MSG_GETS);
    op(6, l, MSG_GETS);
    release_at = cycle + 3000;
    hold_until[0] = release_at;
    issue(0, l, MSG_UPGRADE);
    op(2, l, MSG_UPGRADE);
    expect_copy(2, l, COPY_M);
    expect_copy(0, l, COPY_I);
    op(1, l, MSG_GETS);
    op(3, l, MSG_GETS);
    op(5, l, MSG_GETS);
    op(6, l, MSG_GETS);
    op(7, l, MSG_GETS);
    if (copies(l, COPY_S) != 6) fail("six sharers expected before node 0's Upgrade");
    if (cycle >= release_at) fail("node 0's Upgrade was released before the entry went coarse");
    grants0 = sent(MSG_GRANT);
    data0 = sent(MSG_MEMREAD);
    hold_until[0] = 0;
    wait_done(0, l, 6000);
    if (sent(MSG_GRANT) != grants0) fail("Upgrade with no copy got a Grant from a coarse group");
    if (sent(MSG_MEMREAD) != data0 + 1) fail("Upgrade with no copy not answered with data");
    expect_copy(0, l, COPY_M);
    if (ag[0][l].val != gold[l]) fail("Upgrade filled a stale line");
  end
endtask

// A PutE that reaches home after its line was made a victim and recalled
// from the writeback buffer misses, and must not take a way back
task automatic test_put_miss_allocates();
  int unsigned recalls0;
  int unsigned fwds0;
  int unsigned stale0;
  longint release_at;
  use_nodes(8);
  use_lines(20, 1);
  // Fifteen ways in S2 and X (line 15) owned by node 2, so that X is the
  // cheapest victim of the set
  for (int l = 0; l < 15; l++) begin
    op(0, l, MSG_GETS);
    op(1, l, MSG_GETS);
  end
  op(2, 15, MSG_GETS);
  expect_copy(2, 15, COPY_E);
  wait_quiet(2000);
  stale0 = stale_puts;
  release_at = cycle + 2000;
  hold_until[2] = release_at;
  issue(2, 15, MSG_PUTE);
  recalls0 = sent(MSG_RECALL);
  op(5, 16, MSG_GETM);
  if (sent(MSG_RECALL) != recalls0 + 1) fail("miss on Y did not recall one victim");
  if (ag[2][15].wb != WB_SERVED) fail("owner Recall for X not served from the writeback buffer");
  if (cycle >= release_at) fail("PutE reached home before the recall");
  hold_until[2] = 0;
  wait_done(2, 15, 4000);
  if (stale_puts != stale0 + 1) fail("PutE after the recall not answered as a stale Put");
  // Y keeps its way and its owner
  fwds0 = sent(MSG_FWDGETS);
  op(6, 16, MSG_GETS);
  if (sent(MSG_FWDGETS) != fwds0 + 1) fail("Y lost its entry to the missing PutE");
  expect_copy(5, 16, COPY_S);
  expect_copy(6, 16, COPY_S);
  op(3, 15, MSG_GETS);
  if (ag[3][15].val != gold[15]) fail("X read a stale line after the recall");
endtask

// Stuck bit on a bank's read port: each request sees a single error, is
// fixed once and replays from the held row
bit replay_watch;
int unsigned replays_seen;
int unsigned replays_beside_write;

// The cycle 6 patch replaces every way of a replay's row, so a replay that
// read the array would look the same at the ports. We check the read port
// itself, and count replays that meet a row write in their bank.
always @(posedge clk) begin
  if (rst_n && replay_watch && u_dut.u_pipe.o_issue_own) begin
    replays_seen++;
    if (u_dut.u_pipe.u_dir.i_rd_valid) fail("fix replay read the directory array");
    if (u_dut.u_pipe.o_wr_valid && u_dut.u_pipe.o_wr_bank == u_dut.u_pipe.s5_req_r.line[0]) begin
      replays_beside_write++;
    end
  end
end

task automatic test_held_row_replay();
  int unsigned fixes0;
  int unsigned fixes_all;
  int pair_first;
  use_nodes(8);
  use_lines(24, 2);
  for (int l = 0; l < 8; l++) op(cz_node_t'(l), l, MSG_GETS);
  wait_quiet(2000);
  fixes_all = ev_fix;
  replay_watch = 1'b1;
  force u_dut.u_pipe.u_dir.g_bank[1].u_ram.o_rdata[5] = 1'b1;
  for (int l = 1; l < 24; l += 2) begin
    fixes0 = ev_fix;
    op(cz_node_t'((l + 3) % 8), l, MSG_GETS);
    wait_quiet(2000);
    if (ev_fix - fixes0 > 1) begin
      fail($sformatf("request to %h fixed %0d times", lines[l], ev_fix - fixes0));
    end
  end

  // Misses to sets 3 and 1 of bank 1, held to one due cycle so that they
  // issue back to back. The second request then replays in the cycle in
  // which the first one's fixed row is written.
  pair_first = lines.size();
  for (int p = 0; p < 4; p++) begin
    add_line(line_in_set(3, 100 + p));
    add_line(line_in_set(1, 100 + p));
  end
  for (int p = 0; p < 4; p++) begin
    fixes0 = ev_fix;
    hold_until[p] = cycle + longint'(delay_max) + 1;
    hold_until[p+4] = hold_until[p];
    issue(cz_node_t'(p), pair_first + 2 * p, MSG_GETS);
    issue(cz_node_t'(p + 4), pair_first + 2 * p + 1, MSG_GETS);
    hold_until[p] = 0;
    hold_until[p+4] = 0;
    wait_done(cz_node_t'(p), pair_first + 2 * p, 5000);
    wait_done(cz_node_t'(p + 4), pair_first + 2 * p + 1, 5000);
    wait_quiet(2000);
    if (ev_fix - fixes0 > 2) fail($sformatf("pair %0d fixed %0d times", p, ev_fix - fixes0));
  end
  release u_dut.u_pipe.u_dir.g_bank[1].u_ram.o_rdata[5];
  replay_watch = 1'b0;
  if (ev_fix - fixes_all < 4) fail("stuck bit made too few fix replays");
  if (replays_beside_write == 0) fail("no fix replay met a row write in its bank");
  $display("held row replays %0d, beside a row write %0d", replays_seen, replays_beside_write);
endtask

// AMO on a line owned dirty: the old value and the new line come from the
// owner's RecallData, never from memory
task automatic test_amo_dirty_owner();
  int unsigned reads0;
  int unsigned recalls0;
  use_nodes(8);
  use_lines(8, 4);
  for (int l = 0; l < 2; l++) begin
    op(0, l, MSG_GETM);
    store(0, l);
    if (mem[l] == gold[l]) fail("memory current while the owner holds a store");
    reads0 = sent(MSG_MEMREAD);
    recalls0 = sent(MSG_RECALL);
    if (l == 0) amo(1, l, AMO_ADD, 1'b1, 6'd8, 64'd5);
    else amo(1, l, AMO_XOR, 1'b0, 6'd36, 64'h0000_0000_a5a5_0f0f);
    if (sent(MSG_RECALL) != recalls0 + 1) fail("AMO did not recall the owner");
    if (sent(MSG_MEMREAD) != reads0) fail("AMO read memory although the owner held the line");
    expect_copy(0, l, COPY_I);
    wait_quiet(2000);
    if (mem[l] != gold[l]) fail("memory does not hold the AMO applied to the owner's data");
    read_back(2, l);
  end
endtask

// WritePartial on a line owned dirty: the owner's data is merged under the
// mask and written as a full line
task automatic test_partial_dirty_owner();
  int unsigned partial0;
  int unsigned recalls0;
  use_nodes(8);
  use_lines(8, 4);
  for (int l = 0; l < 2; l++) begin
    op(1, l, MSG_GETM);
    store(1, l);
    if (mem[l] == gold[l]) fail("memory current while the owner holds a store");
    partial0 = partial_writes;
    recalls0 = sent(MSG_RECALL);
    iop_write(l, l == 0 ? 64'h00f0_0000_0000_0f0f : 64'hffff_0000_0000_0001, 1'b0);
    wait_iop(l, 5000);
    if (sent(MSG_RECALL) != recalls0 + 1) fail("WritePartial did not recall the owner");
    if (partial_writes != partial0) fail("dirty data not merged into a full-line write");
    expect_copy(1, l, COPY_I);
    wait_quiet(2000);
    if (mem[l] != gold[l]) fail("memory does not hold the owner's data with the new bytes");
    read_back(2, l);
  end
endtask

// Random traffic on a small directory with the tracker watch on, until the
// named cover is reached
task automatic test_pipe_race(input string name);
  pipe_checks = 1'b1;
  test_random();
  pipe_checks = 1'b0;
  $display("COVER match_retire %0d match_retire_low %0d new_behind_victim %0d", cv_match_retire,
           cv_match_retire_low, cv_new_behind_victim);
  $display("COVER pipe_victim_match %0d one_free_wait %0d one_free_victim %0d",
           cv_pipe_victim_match, cv_one_free_wait, cv_one_free_victim);
  case (name)
    "match_retiring_tracker": begin
      if (cv_match_retire == 0) fail("no request matched a retiring tracker");
    end
    "match_self_reuse": begin
      if (cv_match_retire_low == 0) fail("no matched retiring tracker below the lowest free one");
    end
    "victim_same_cycle": begin
      if (cv_new_behind_victim == 0) begin
        fail("no request met a victim tracker allocated in its cycle 1");
      end
      if (cv_pipe_victim_match == 0) fail("no request in cycles 2 and 3 met a fresh victim");
    end
    default: begin
      if (cv_one_free_wait == 0) fail("no request waited with one tracker free");
      if (cv_one_free_victim == 0) fail("no victim took the last free tracker");
    end
  endcase
endtask

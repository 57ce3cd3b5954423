// Races across sockets and the sequences of the two-socket counterexamples.
// Each sequence is swept over start offsets, since the interleaving inside
// the bridge cannot be steered from the ports.

// A request started offset cycles after the ones already out
task race(int offset, int s, int t, cz_tb_op_e kind, cz_line_t line, output cz_tb_op second);
  env.wait_cycles(offset);
  second = start(s, t, kind, line);
endtask

// Each case of "Where requests meet across sockets"
task t_races();
  cz_line_t pool[$];
  env.boot(2);
  line_pool(cfg.lines, -1, pool);
  for (int round = 0; round < cfg.rounds; round++) begin
    for (int h = 0; h < 2; h++) begin
      int r;
      cz_line_t x;
      cz_tb_op ops[$];
      cz_tb_op op;
      int shares;
      r = 1 - h;
      x = new_line(h);

      // L2s in both sockets, and L2s of one socket, on one line
      foreach (env.side[s])
      foreach (env.side[s].l2[t])
      ops.push_back(start(s, t, (s + t + round) % 3 == 0 ? OP_STORE : OP_LOAD, x));
      wait_all(ops);
      ops.delete();
      foreach (env.side[r].l2[t]) ops.push_back(start(r, t, t % 2 == 0 ? OP_STORE : OP_LOAD, x));
      wait_all(ops);
      ops.delete();
      rm.hit("sock_race_one_line");

      // A remote and a local request on one line
      ops.push_back(start(r, 0, OP_STORE, x));
      race(round % 24, h, 1, OP_STORE, x, op);
      ops.push_back(op);
      wait_all(ops);
      ops.delete();

      // A snoop against a transaction inside the snooped socket
      store(r, 0, x);
      ops.push_back(start(r, 1, OP_LOAD, x));
      race(round % 16, h, 0, OP_STORE, x, op);
      ops.push_back(op);
      wait_all(ops);
      ops.delete();

      // A give-up against a snoop
      store(r, 0, x);
      ops.push_back(start(r, 0, OP_EVICT, x));
      race(round % 20, h, 1, OP_LOAD, x, op);
      ops.push_back(op);
      wait_all(ops);
      ops.delete();

      // A local GetS to a remote line owned in the same socket
      store(r, 1, x);
      shares = env.side[r].l2[1].probes_seen(x, PROBE_SHARE);
      load(r, 0, x, FILL_S);
      if (env.side[r].l2[1].probes_seen(x, PROBE_SHARE) != shares + 1)
        rm.error("local GetS of a remote line: no PROBE_SHARE at the owner");
      expect_state(r, 1, x, L2_STATE_S, "owner after a local GetS");
      rm.hit("sock_race_local_gets_remote_owner");

      // DMA read with and without an owner in the DMA port's socket, and
      // DMA at the home socket while the other socket holds the line
      store(r, 0, x);
      dma_burst(r, x, 1'b0);
      env.side[r].dma.wait_idle();
      expect_state(r, 0, x, L2_STATE_M, "owner after a DMA read in its socket");
      dma_burst(h, x, 1'b0);
      env.side[h].dma.wait_idle();
      dma_burst(r, x, 1'b1, round % 2);
      env.side[r].dma.wait_idle();
      foreach (env.side[s])
      foreach (env.side[s].l2[t]) expect_state(s, t, x, L2_STATE_I, "after a remote DMA write");

      // AMO on a remote line, then AMO, DMA and L2 requests from both sockets
      load(r, 1, x);
      load(h, 1, x);
      env.wait_op(start_amo(r, 1, x));
      foreach (env.side[s])
      foreach (env.side[s].l2[t]) expect_state(s, t, x, L2_STATE_I, "after a remote AMO");
      ops.push_back(start_amo(r, 0, x));
      ops.push_back(start_amo(h, 0, x));
      ops.push_back(start(r, 1, OP_STORE, x));
      ops.push_back(start(h, 1, OP_LOAD, x));
      dma_burst(r, x, round % 2, 1'b0);
      dma_burst(h, x, 1 - round % 2, 1'b1);
      wait_all(ops);
      ops.delete();
      env.side[r].dma.wait_idle();
      env.side[h].dma.wait_idle();
      rm.hit("sock_race_amo_dma_l2");
    end

    // A commit of unchanged tables in both sockets during traffic
    foreach (env.side[s]) env.side[s].start_random(cfg.ops, pool);
    env.wait_cycles(300);
    fork
      env.side[0].apb.commit(tiles);
      env.side[1].apb.commit(tiles);
    join
    env.wait_idle();
    rm.hit("sock_race_commit_in_traffic");
  end
  env.finish();
endtask

// Socket 1 gets X in E and goes to S with socket 0's load. Socket 1's
// RemoteGetS then waits at home behind socket 0's Upgrade, whose Inv snoop
// must be served at once. Then an Upgrade of socket 1 overtaken by the
// snoop must come back as data.
task t_snoop_meets_remote_wait();
  env.boot(2);
  for (int round = 0; round < cfg.rounds; round++) begin
    cz_line_t x;
    cz_tb_op  ops[$];
    cz_tb_op  op;
    x = new_line(0);
    load(1, 1, x, FILL_E);
    load(0, 0, x, FILL_S);
    ops.push_back(start(0, 0, OP_STORE, x));
    race(round % 30, 1, 0, OP_LOAD, x, op);
    ops.push_back(op);
    wait_all(ops);
    ops.delete();

    // The Upgrade of a sharer of socket 1 against a GetM of socket 0
    load(1, 1, x);
    load(0, 1, x);
    ops.push_back(start(1, 1, OP_STORE, x));
    race(round % 12, 0, 0, OP_STORE, x, op);
    ops.push_back(op);
    wait_all(ops);
    rm.hit("sock_snoop_meets_remote_wait_round");
  end
  env.finish();
endtask

// Socket 1 takes X in M and resets. Case 0: socket 0 loads X while the link
// is down. Case 1: the link is up again first, so the snoop reaches the
// restarted proxy home. Case 2: the restarted socket asks for X itself.
// Each load must return memory's value and the home must log the line.
task t_restart_cases(int which);
  env.boot(2);
  foreach (env.side[s]) env.side[s].irq_allowed = 1'b1;
  for (int round = 0; round < cfg.rounds; round++) begin
    cz_line_t x;
    int home;
    x = new_line(0);
    home = int'(tile_node(k, env.side[0].remap_tile[cz_fold6(x)]));
    clear_all_errors();
    void'(start(1, 0, OP_STORE, x));
    env.wait_cycles(which == 0 ? 20 + round * 50 : 400);
    env.side[1].reset_left = 20;
    env.side[0].set_phase(PHASE_MOVING);
    env.wait_cycles(2);
    env.side[1].rebase_home_lines();
    env.side[1].mark_lost_candidates(env.side[0]);
    env.wait_closed(0);
    env.side[0].set_phase(PHASE_DOWN);
    if (which == 0) load(0, 0, x);
    env.side[1].wait_reset_done();
    env.side[1].configure(2);
    env.link_up();
    if (which == 1) load(0, 0, x);
    if (which == 2) load(1, 0, x);
    if (rm.lost_found.exists(x)) begin
      expect_record(0, home, ERR_LINE_LOST, -1, "line lost with socket 1", 1, x);
      rm.hit("sock_restart_line_logged");
    end
    if (which == 1) expect_cause(1, 2, 1'b0, "snoop at the restarted proxy home");
    rm.lost_found.delete();
    if (rm.lost_pending.exists(x)) load(0, 1, x);
    env.wait_idle();
  end
  env.finish();
endtask

// Socket 1 evicts an E line with PutE while its REQ flits are held on the
// link, and socket 0's load sends a FwdGetS that crosses the give-up
task t_pute_snoop_cross();
  env.boot(2);
  for (int round = 0; round < cfg.rounds; round++) begin
    cz_line_t x;
    cz_tb_op  ops[$];
    cz_tb_op  op;
    x = new_line(0);
    load(1, 0, x, FILL_E);
    env.phy.hold[1] = 1'b1;
    ops.push_back(start(1, 0, OP_EVICT, x));
    race(round % 25, 0, 0, OP_LOAD, x, op);
    ops.push_back(op);
    env.wait_cycles(150);
    env.phy.hold[1] = 1'b0;
    wait_all(ops);
    load(1, 1, x);
    rm.hit("sock_pute_snoop_cross_round");
  end
  env.finish();
endtask

// Socket 1's tile takes X in M, a second tile's GetS is served inside the
// socket, and the Downgrade lets socket 0 read the value written in socket 1
task t_local_gets_downgrade();
  env.boot(2);
  for (int round = 0; round < cfg.rounds; round++) begin
    cz_line_t x;
    x = new_line(0);
    store(1, round % tiles, x, FILL_M);
    load(1, (round + 1) % tiles, x, FILL_S);
    expect_state(1, round % tiles, x, L2_STATE_S, "owner after a local GetS");
    load(0, 0, x, FILL_S);
    store(0, 1, x);
    load(1, round % tiles, x);
    rm.hit("sock_downgrade_round");
  end
  env.finish();
endtask

// Tile A owns X, tile B's GetS turns into a Downgrade and tile C's GetS,
// which would go remote, must wait for the Downgrade's RemoteAck
task t_downgrade_then_remote_gets();
  env.boot(2);
  for (int round = 0; round < cfg.rounds; round++) begin
    cz_line_t x;
    cz_tb_op  ops[$];
    cz_tb_op  op;
    x = new_line(0);
    store(1, 0, x, FILL_M);
    env.phy.hold[0] = round % 2 == 1;
    ops.push_back(start(1, 1, OP_LOAD, x));
    race(round % 20, 1, 2 % tiles, OP_LOAD, x, op);
    ops.push_back(op);
    env.wait_cycles(100);
    env.phy.hold[0] = 1'b0;
    wait_all(ops);
    ops.delete();
    store(0, 0, x);
    foreach (env.side[1].l2[t]) expect_state(1, t, x, L2_STATE_I, "socket 1 after socket 0's GetM");
    load(1, 2 % tiles, x);
    rm.hit("sock_downgrade_then_remote_gets_round");
  end
  env.finish();
endtask

// An owned proxy victim gives up its line with RemotePutM or RemotePutE,
// and a new GetS for that line follows at once
task t_victim_then_remote_gets();
  env.boot(2);
  for (int round = 0; round < cfg.rounds; round++) begin
    cz_line_t x;
    cz_line_t set_lines[$];
    cz_tb_op ops[$];
    x = new_line(0);
    for (int i = 0; i <= DIR_WAYS; i++) set_lines.push_back(set_mate(x, i + 1 + round * 20));
    if (round % 2 == 0) load(1, 0, x, FILL_E);
    else store(1, 0, x, FILL_M);
    foreach (set_lines[i]) begin
      ops.push_back(start(1, 1 + i % (tiles - 1), OP_STORE, set_lines[i]));
      ops.push_back(start(1, 0, OP_LOAD, x));
    end
    wait_all(ops, 40000);
    load(0, 0, x);
    rm.hit("sock_victim_then_remote_gets_round");
  end
  env.finish();
endtask

// Line X is shared in socket 1 and a third tile's GetS goes remote while
// socket 0's GetM sends an Inv snoop, which must pass the waiting GetS
task t_snoop_passes_remote();
  env.boot(2);
  for (int round = 0; round < cfg.rounds; round++) begin
    cz_line_t x;
    cz_tb_op  ops[$];
    cz_tb_op  op;
    x = new_line(0);
    load(1, 0, x, FILL_E);
    load(1, 1, x, FILL_S);
    ops.push_back(start(1, 2 % tiles, OP_LOAD, x));
    race(round % 24, 0, 0, OP_STORE, x, op);
    ops.push_back(op);
    wait_all(ops);
    rm.hit("sock_snoop_passes_remote_round");
  end
  env.finish();
endtask

// A tile of socket 1 owns X, a second tile's GetS is forwarded locally with
// a third one's asleep behind it, and socket 0's GetM snoops in between
task t_snoop_cuts_in();
  env.boot(2);
  for (int round = 0; round < cfg.rounds; round++) begin
    cz_line_t x;
    cz_tb_op  ops[$];
    cz_tb_op  op;
    x = new_line(0);
    store(1, 0, x, FILL_M);
    ops.push_back(start(1, 1, OP_LOAD, x));
    ops.push_back(start(1, 2 % tiles, OP_LOAD, x));
    race(round % 20, 0, 0, OP_STORE, x, op);
    ops.push_back(op);
    wait_all(ops);
    rm.hit("sock_snoop_cuts_in_round");
  end
  env.finish();
endtask

// Two GetS of socket 1 for a shared line, one in the pipeline and one
// asleep behind it, with socket 0's Inv snoop issued right behind the first
task t_snoop_behind_request_in_pipe();
  env.boot(2);
  for (int round = 0; round < cfg.rounds; round++) begin
    cz_line_t x;
    cz_tb_op  ops[$];
    cz_tb_op  op;
    x = new_line(0);
    load(1, 0, x, FILL_E);
    load(1, 1, x, FILL_S);
    evict(1, 1, x);
    evict(1, 0, x);
    ops.push_back(start(1, 2 % tiles, OP_LOAD, x));
    ops.push_back(start(1, 3 % tiles, OP_LOAD, x));
    race(round % 16, 0, 0, OP_STORE, x, op);
    ops.push_back(op);
    wait_all(ops);
    rm.hit("sock_snoop_behind_request_round");
  end
  env.finish();
endtask

// A tile of socket 1 gets X in M remotely and evicts it at once, so the
// RemotePutM can reach the proxy agent before the GetM's RemoteUnblock
task t_agent_tracker_per_line();
  env.boot(2);
  for (int round = 0; round < cfg.rounds; round++) begin
    cz_tb_op  ops  [$];
    cz_line_t lines[$];
    foreach (env.side[1].l2[t]) begin
      cz_line_t x;
      x = new_line(0);
      lines.push_back(x);
      ops.push_back(start(1, t, OP_STORE, x, FILL_M));
      ops.push_back(start(1, t, OP_EVICT, x));
    end
    wait_all(ops);
    // The home's GetS may meet the RemotePutM and be served from the
    // give-up buffer, so either grant is right
    foreach (lines[i]) load(0, i % tiles, lines[i]);
    rm.hit("sock_agent_tracker_per_line_round");
  end
  env.finish();
endtask

// The open issue: socket 0 disables the link while socket 1 still reads its
// S copy of a line of socket 0, and socket 0 grants that line in M. The
// specification does not keep this coherent, so this test fails.
task t_home_reset_stale_copy();
  env.boot(2);
  foreach (env.side[s]) env.side[s].irq_allowed = 1'b1;
  for (int round = 0; round < cfg.rounds; round++) begin
    cz_line_t x;
    x = new_line(0);
    load(1, 0, x, FILL_E);
    load(0, 1, x, FILL_S);
    foreach (env.side[s]) env.side[s].set_phase(PHASE_MOVING);
    fork
      env.side[0].enable_link(1'b0);
      begin
        env.wait_cycles(4);
        store(0, 0, x);
      end
      for (int i = 0; i < 20; i++) begin
        load(1, 0, x);
        env.wait_cycles(2);
      end
    join
    fork
      env.wait_closed(0);
      env.wait_closed(1);
    join
    env.wait_idle();
    env.link_up();
  end
  env.finish();
endtask

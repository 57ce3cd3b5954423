// Bring-up, remote transactions, traffic and streams

// One socket each: SOCKETS = 1, the link disabled, local traffic in both
task t_one();
  cz_line_t pool[2][$];
  env.boot(1);
  foreach (env.side[s]) begin
    logic [31:0] word;
    env.side[s].apb.read_check(REG_SOCKET, 32'h0000_2f01 | (32'(s) << 16));
    env.side[s].apb.read_check(REG_LINK_STATUS, 32'h0);
    line_pool(cfg.lines, s, pool[s]);
    env.side[s].start_random(cfg.ops, pool[s]);
  end
  fork
    if (cfg.dma_pct > 0) dma_traffic(0, pool[0], cfg.ops * cfg.dma_pct / 100);
    if (cfg.dma_pct > 0) dma_traffic(1, pool[1], cfg.ops * cfg.dma_pct / 100);
  join
  env.wait_idle();
  for (int d = 0; d < 2; d++) begin
    if (env.phy.flits[d][0] + env.phy.flits[d][1] + env.phy.flits[d][2] + env.phy.flits[d][3] != 0 ||
        env.phy.credits[d][0] + env.phy.credits[d][1] + env.phy.credits[d][2] != 0) begin
      rm.error($sformatf("socket %0d sent on a disabled link", d));
    end
  end
  rm.hit("sock_one_quiet_link");
  env.finish();
endtask

// Both sockets boot with two sockets and the link comes up, no traffic
task t_link_up();
  longint unsigned ctrl_before[2];
  env.boot(2);
  foreach (env.side[s]) begin
    logic [31:0] word;
    env.side[s].apb.read_check(REG_SOCKET, 32'h0000_2f02 | (32'(s) << 16));
    env.side[s].apb.read_check(REG_LINK_CTRL, 32'h1);
    env.side[s].apb.read_check(env.side[s].apb.REG_CONFIG, 32'(1) << CONFIG_SOCK,
                               32'(1) << CONFIG_SOCK);
    env.side[s].apb.read_check(env.side[s].apb.REG_STATUS, 32'h0, 32'(1) << STATUS_SOCK_CFG_ERR);
    env.side[s].apb.read_check(env.side[s].apb.REG_IRQ_STATUS, 32'h0);
    expect_link_err(s, 0, 0, 0, 0, "idle link");
  end

  // An idle link carries a LinkIdle at least every 16 cycles and nothing else
  ctrl_before[0] = env.phy.flits[0][3];
  ctrl_before[1] = env.phy.flits[1][3];
  env.wait_cycles(320);
  for (int d = 0; d < 2; d++) begin
    if (env.phy.flits[d][3] - ctrl_before[d] < 19) begin
      rm.error($sformatf(
               "socket %0d sent %0d CTRL flits in 320 idle cycles",
               d,
               env.phy.flits[d][3] - ctrl_before[d]
               ));
    end
    if (env.phy.flits[d][0] + env.phy.flits[d][1] + env.phy.flits[d][2] != 0) begin
      rm.error($sformatf("socket %0d sent REQ, SNP or RSP flits with no traffic", d));
    end
  end
  env.side[0].check_up_figures(env.link_delay);
  env.side[1].check_up_figures(env.link_delay);
  env.finish();
endtask

// Remote GetS, GetM, Upgrade, PutE and PutM from each socket, with the fill
// kinds the protocol gives
task t_remote_txn();
  env.boot(2);
  for (int round = 0; round < cfg.rounds; round++) begin
    for (int h = 0; h < 2; h++) begin
      int r;
      int a;
      int b;
      cz_line_t x;
      cz_line_t y;
      cz_line_t z;
      r = 1 - h;
      a = round % tiles;
      b = (round + 1) % tiles;
      x = new_line(h);
      y = new_line(h);
      z = new_line(h);

      // GetS from I, then a local GetS served inside the socket (Downgrade)
      load(r, a, x, FILL_E);
      load(r, b, x, FILL_S);
      expect_state(r, a, x, L2_STATE_S, "owner after a local GetS");
      load(h, a, x, FILL_S);

      // Upgrade of a remote S line, then the home socket reads it back
      store(r, a, x, FILL_UPGRADE);
      expect_state(r, b, x, L2_STATE_I, "sharer after the remote Upgrade");
      expect_state(h, a, x, L2_STATE_I, "home sharer after the remote Upgrade");
      load(h, b, x, FILL_S);
      store(h, b, x);

      // GetM from I, PutM, and the data back at home
      store(r, a, y, FILL_M);
      watch(y);
      evict(r, a, y);
      gets_after_giveup(h, a, y, REQ_PUTM);

      // GetS to E, PutE, and home's GetM
      load(r, b, z, FILL_E);
      evict(r, b, z);
      store(h, b, z, FILL_M);
      load(r, a, z, FILL_S);
      rm.hit("sock_remote_txn_round");
    end
  end
  env.finish();
endtask

// Design review 13: tile K-1's own L2 shares, owns and upgrades lines the
// other socket requests, and a PutM crosses with tile K-1 as the new owner
task t_tile_k1();
  env.boot(2);
  for (int round = 0; round < cfg.rounds; round++) begin
    for (int h = 0; h < 2; h++) begin
      int r;
      int other;
      cz_line_t x;
      cz_line_t y;
      cz_tb_op ops[$];
      r = 1 - h;
      other = corner == 0 ? 1 : 0;
      x = new_line(h);
      y = new_line(r);

      // Tile K-1 of the home socket shares X, the other socket takes it in M
      load(h, corner, x);
      load(h, other, x, FILL_S);
      store(r, other, x, FILL_M);
      expect_state(h, corner, x, L2_STATE_I, "tile K-1 after the remote GetM");
      expect_state(h, other, x, L2_STATE_I, "sharer after the remote GetM");
      load(h, corner, x, FILL_S);
      store(h, corner, x);
      load(r, other, x, FILL_S);
      store(h, corner, x);
      expect_state(r, other, x, L2_STATE_I, "remote sharer after tile K-1's Upgrade");

      // The other socket's PutM crosses tile K-1's GetM
      store(r, other, x, FILL_M);
      ops.push_back(start(r, other, OP_EVICT, x));
      env.wait_cycles(round * 3 % 40);
      ops.push_back(start(h, corner, OP_STORE, x, FILL_M));
      wait_all(ops);
      ops.delete();

      // Tile K-1 of the requesting socket owns a remote line the home wants
      store(h, corner, y, FILL_M);
      load(r, other, y, FILL_S);
      store(h, corner, y);
      ops.push_back(start(r, corner, OP_STORE, y));
      ops.push_back(start(r, other, OP_LOAD, y));
      wait_all(ops);
      rm.hit("sock_tile_k1_round");
    end
  end
  env.finish();
endtask

// Random traffic on lines of both homes from both sockets
task t_random();
  cz_line_t pool[$];
  env.boot(2);
  line_pool(cfg.lines, -1, pool);
  foreach (env.side[s]) env.side[s].start_random(cfg.ops, pool);
  fork
    if (cfg.dma_pct > 0) dma_traffic(0, pool, cfg.ops * cfg.dma_pct / 100);
    if (cfg.dma_pct > 0) dma_traffic(1, pool, cfg.ops * cfg.dma_pct / 100);
  join
  env.wait_idle();
  env.finish();
endtask

// Random traffic in rounds; between rounds one socket disables the link,
// and remote requests in both sockets must end in error completions
task t_random_err();
  cz_line_t pool[$];
  env.boot(2);
  foreach (env.side[s]) env.side[s].irq_allowed = 1'b1;
  line_pool(cfg.lines, -1, pool);
  for (int round = 0; round < cfg.rounds; round++) begin
    int off;
    off = round % 2;
    foreach (env.side[s]) env.side[s].start_random(cfg.ops, pool);
    fork
      if (cfg.dma_pct > 0) dma_traffic(0, pool, cfg.ops * cfg.dma_pct / 200);
      if (cfg.dma_pct > 0) dma_traffic(1, pool, cfg.ops * cfg.dma_pct / 200);
    join
    env.wait_idle();
    link_off(off, 1'b0);
    foreach (env.side[s]) env.side[s].start_random(cfg.ops / 2, pool);
    fork
      if (cfg.dma_pct > 0) dma_traffic(0, pool, cfg.ops * cfg.dma_pct / 400);
      if (cfg.dma_pct > 0) dma_traffic(1, pool, cfg.ops * cfg.dma_pct / 400);
    join
    env.wait_idle();
    env.side[off].set_phase(PHASE_MOVING);
    env.side[1-off].set_phase(PHASE_MOVING);
    env.link_up();
    rm.hit("sock_random_err_round");
  end
  env.finish();
endtask

// Take the link down with traffic stopped: ENABLE = 0 at one socket, or a
// cut of the PHY. Lines that died with it are settled from memory.
task link_off(int off, bit cut);
  foreach (env.side[s]) begin
    env.side[s].set_phase(PHASE_MOVING);
    env.side[s].mark_lost_candidates(env.side[1-s]);
  end
  if (cut) env.phy.cut = 1'b1;
  else env.side[off].enable_link(1'b0);
  fork
    env.wait_closed(0);
    env.wait_closed(1);
  join
  env.wait_idle(20000, "flush of remote lines");
  rm.settle_lost();
  foreach (env.side[s]) env.side[s].set_phase(PHASE_DOWN);
endtask

// Requests in the first cycle after each reset, of both sockets and of
// each alone, to lines whose home the commit does not move
task t_first_cycle();
  cz_line_t pool[$];
  line_pool(cfg.lines, -1, pool);
  foreach (env.side[s]) env.side[s].irq_allowed = 1'b1;
  for (int round = 0; round < 3; round++) begin
    cz_tb_op ops[$];
    bit reset_now[2];
    int done_before[2][];
    reset_now[0] = round != 2;
    reset_now[1] = round != 1;
    if (round > 0) begin
      env.flush();
      foreach (env.side[s]) if (reset_now[s]) env.side[s].reset_left = 10;
      env.wait_cycles(2);
    end
    foreach (env.side[s]) begin
      done_before[s] = new[tiles];
      if (!reset_now[s]) continue;
      foreach (env.side[s].l2[t]) begin
        done_before[s][t] = env.side[s].l2[t].completed;
        ops.push_back(start(s, t, t % 2 == 0 ? OP_STORE : OP_LOAD, stable_line(s)));
      end
    end
    foreach (env.side[s]) env.side[s].wait_reset_done();
    env.wait_cycles(40);
    foreach (env.side[s]) begin
      if (!reset_now[s]) continue;
      foreach (env.side[s].l2[t]) begin
        if (env.side[s].l2[t].completed != done_before[s][t]) begin
          rm.error($sformatf("socket %0d tile %0d completed a request before the commit", s, t));
        end
        if (env.side[s].l2[t].pend.size() == 0) begin
          rm.error($sformatf("socket %0d tile %0d has no request out after reset", s, t));
        end
      end
      env.side[s].rebase_home_lines();
    end
    fork
      if (reset_now[0]) env.side[0].configure(2);
      if (reset_now[1]) env.side[1].configure(2);
    join
    env.link_up();
    wait_all(ops);
    rm.hit("sock_first_cycle_round");
    foreach (env.side[s]) env.side[s].start_random(cfg.ops, pool);
    env.wait_idle();
  end
  env.finish();
endtask

// AMOs, DMA reads and full and partial DMA writes on remote lines and on
// lines the other socket holds, and coarse entries that include the other
// socket
task t_amo_dma();
  env.boot(2);
  for (int round = 0; round < cfg.rounds; round++) begin
    for (int h = 0; h < 2; h++) begin
      int r;
      cz_line_t x;
      cz_tb_op ops[$];
      r = 1 - h;

      // AMO on a remote line from I, S and M, and from the home socket on
      // a line the other socket holds
      x = new_line(h);
      env.wait_op(start_amo(r, 0, x));
      load(r, 0, x);
      env.wait_op(start_amo(r, 0, x));
      expect_state(r, 0, x, L2_STATE_I, "AMO requester after its AMO");
      store(r, 1, x);
      env.wait_op(start_amo(r, 1, x));
      store(r, 0, x);
      env.wait_op(start_amo(h, 0, x));
      expect_state(r, 0, x, L2_STATE_I, "remote owner after a home AMO");

      // DMA of the requesting socket: read with a local owner, read, full
      // and partial writes
      store(r, 1, x);
      dma_burst(r, x, 1'b0);
      env.side[r].dma.wait_idle();
      expect_state(r, 1, x, L2_STATE_M, "owner after a DMA read in its socket");
      dma_burst(r, x, 1'b1, 1'b0);
      env.side[r].dma.wait_idle();
      expect_state(r, 1, x, L2_STATE_I, "owner after a remote DMA write");
      load(h, 0, x);
      dma_burst(r, x, 1'b1, 1'b1);
      env.side[r].dma.wait_idle();
      expect_state(h, 0, x, L2_STATE_I, "home sharer after a remote DMA write");
      dma_burst(r, x, 1'b0);

      // DMA of the home socket on a line the other socket holds
      store(r, 0, x);
      dma_burst(h, x, 1'b0);
      env.side[h].dma.wait_idle();
      store(r, 0, x);
      dma_burst(h, x, 1'b1, 1'b0);
      env.side[h].dma.wait_idle();
      expect_state(r, 0, x, L2_STATE_I, "remote owner after a home DMA write");

      // Coarse entry: every tile of both sockets shares the line, then a
      // store, an AMO and a DMA write from each side
      for (int op = 0; op < 3; op++) begin
        foreach (env.side[s]) foreach (env.side[s].l2[t]) ops.push_back(start(s, t, OP_LOAD, x));
        wait_all(ops);
        ops.delete();
        if (tiles > DIR_PTRS) rm.hit("sock_coarse_with_remote");
        case (op)
          0: store((round + h) % 2, round % tiles, x);
          1: env.wait_op(start_amo((round + h + 1) % 2, 0, x));
          default: begin
            dma_burst((round + h) % 2, x, 1'b1, round % 2);
            env.side[(round+h)%2].dma.wait_idle();
          end
        endcase
        foreach (env.side[s])
        foreach (env.side[s].l2[t]) begin
          if (op < 2 && !(op == 0 && s == (round + h) % 2 && t == round % tiles))
            expect_state(s, t, x, L2_STATE_I, "sharer after a write to a coarse line");
        end
      end
      env.wait_idle();
      rm.hit("sock_amo_dma_round");
    end
  end
  env.finish();
endtask

// Every tile of socket 1 streams reads of lines homed in socket 0. The RSP
// class out of socket 0 must carry a flit in at least 90% of the cycles.
task t_stream_read();
  cz_line_t lines[$];
  longint unsigned start_cycle;
  longint unsigned start_flits;
  longint unsigned busy;
  longint unsigned window;
  env.boot(2);
  for (int i = 0; i < cfg.ops * tiles; i++) lines.push_back(new_line(0));
  foreach (env.side[1].l2[t]) begin
    env.side[1].l2[t].max_out = AGENT_MSHRS;
    for (int i = 0; i < cfg.ops; i++) void'(start(1, t, OP_LOAD, lines[t*cfg.ops+i]));
  end
  env.wait_cycles(400);
  start_cycle = env.cycle;
  start_flits = env.phy.flits[0][2];
  env.wait_cycles(2000);
  window = env.cycle - start_cycle;
  busy   = env.phy.flits[0][2] - start_flits;
  rm.note($sformatf("RSP from socket 0: %0d flits in %0d cycles", busy, window));
  if (busy * 10 < window * 9) begin
    rm.error($sformatf("RSP from socket 0 busy in %0d of %0d cycles, below 90%%", busy, window));
  end else begin
    rm.hit("sock_rsp_90_percent");
  end
  env.wait_idle();
  env.finish();
endtask

// Design review 16: both sockets stream remote reads and writes while tile
// K-1's L2 misses on remote lines, with a watchdog on progress
task t_both_stream();
  cz_line_t pool[2][$];
  int done_before;
  int stuck;
  env.boot(2);
  line_pool(cfg.lines, 1, pool[0]);
  line_pool(cfg.lines, 0, pool[1]);
  foreach (env.side[s]) begin
    foreach (env.side[s].l2[t]) env.side[s].l2[t].max_out = AGENT_MSHRS;
    env.side[s].start_random(cfg.ops, pool[s]);
  end
  stuck = 0;
  done_before = 0;
  while (!env.idle() && stuck < 5) begin
    int done_now;
    env.wait_cycles(2000);
    done_now = 0;
    foreach (env.side[s]) foreach (env.side[s].l2[t]) done_now += env.side[s].l2[t].completed;
    if (done_now == done_before) stuck++;
    else stuck = 0;
    done_before = done_now;
  end
  if (stuck >= 5) rm.error("no request completed in 10,000 cycles of two-way streaming");
  else rm.hit("sock_both_stream_done");
  env.wait_idle();
  env.finish();
endtask

// Design review 15: the proxy line buffers that give-ups may take are all
// bound while remote reads return and a snoop needs the last buffer
task t_giveup_buffers();
  env.boot(2);
  for (int round = 0; round < cfg.rounds; round++) begin
    cz_line_t owned[$];
    cz_line_t reads[$];
    cz_line_t snooped;
    cz_tb_op ops[$];
    for (int i = 0; i < 8; i++) owned.push_back(new_line(0));
    for (int i = 0; i < 8; i++) reads.push_back(new_line(0));
    snooped = new_line(0);
    foreach (owned[i]) store(1, i % tiles, owned[i]);
    store(1, 0, snooped);

    // Answers from socket 0 are held while socket 1 gives up eight lines,
    // reads eight more and is snooped for the ninth
    env.phy.hold[0] = 1'b1;
    foreach (owned[i]) ops.push_back(start(1, i % tiles, OP_EVICT, owned[i]));
    foreach (reads[i]) ops.push_back(start(1, (i + 1) % tiles, OP_LOAD, reads[i]));
    env.wait_cycles(20 + round * 17);
    ops.push_back(start(0, 0, OP_LOAD, snooped));
    env.wait_cycles(300);
    env.phy.hold[0] = 1'b0;
    wait_all(ops, 40000);
    rm.hit("sock_giveup_buffers_round");
  end
  env.finish();
endtask

// Design review 14: a proxy victim followed at once by a remote GetM, and
// an Upgrade right after a Downgrade, while the home socket's request
// network is loaded by its own tiles
task t_victim_overtake();
  env.boot(2);
  for (int round = 0; round < cfg.rounds; round++) begin
    cz_line_t set_lines[$];
    cz_line_t noise[$];
    cz_line_t x;
    cz_tb_op ops[$];
    x = new_line(0);
    for (int i = 0; i <= DIR_WAYS; i++) set_lines.push_back(set_mate(x, i + 1 + round * 20));
    for (int i = 0; i < 8; i++) noise.push_back(new_line(0));
    store(1, 0, x, FILL_M);

    // Socket 0 floods its request network while socket 1 fills the proxy
    // set, so that X becomes a victim, and asks for X again at once
    env.side[0].start_random(40, noise);
    foreach (set_lines[i]) ops.push_back(start(1, 1 + i % (tiles - 1), OP_STORE, set_lines[i]));
    foreach (set_lines[i]) ops.push_back(start(1, 0, OP_STORE, x));
    wait_all(ops, 40000);
    ops.delete();

    // Downgrade, then an Upgrade of a second tile of the same socket
    store(1, 0, x);
    ops.push_back(start(1, 1, OP_LOAD, x));
    env.wait_cycles(round % 8);
    ops.push_back(start(1, 2 % tiles, OP_LOAD, x));
    wait_all(ops);
    ops.delete();
    ops.push_back(start(1, 1, OP_STORE, x));
    ops.push_back(start(0, 1, OP_LOAD, x));
    wait_all(ops);
    env.wait_idle();
    rm.hit("sock_victim_overtake_round");
  end
  env.finish();
endtask

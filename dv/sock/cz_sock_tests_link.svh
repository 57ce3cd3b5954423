// Link down, link rules and the reset of one socket

cz_link_state_e state_seen[2];

// Take the link down with traffic stopped, by ENABLE = 0 at one socket or
// by a cut of the PHY, then check the counters, the error completions of
// remote requests and the link coming back
task t_link_down(bit cut);
  cz_line_t pool[$];
  env.boot(2);
  foreach (env.side[s]) env.side[s].irq_allowed = 1'b1;
  line_pool(cfg.lines, -1, pool);
  for (int round = 0; round < cfg.rounds; round++) begin
    int off;
    int dirty[2];
    int errors_before[2];
    int junk_before[2];
    off = round % 2;
    foreach (env.side[s]) env.side[s].start_random(cfg.ops, pool);
    env.wait_idle();
    clear_all_errors();
    foreach (env.side[s]) begin
      dirty[s] = env.side[s].dirty_remote_lines();
      errors_before[s] = env.side[s].err_completions + env.side[s].err_dma;
      junk_before[s] = env.side[s].junk_putms;
    end
    link_off(off, cut);
    foreach (env.side[s]) begin
      bit noticed;
      noticed = cut || s != off;
      expect_link_err(s, noticed, 0, 0, dirty[s], "after the link went down");
      expect_cause(s, CAUSE_LINK, noticed, "after the link went down");
      if (noticed) begin
        expect_record(s, corner, ERR_LINK, cut ? int'(LINKERR_TIMEOUT) : int'(LINKERR_DOWN),
                      "link down");
      end
      if (dirty[s] > 0) expect_cause(s, CAUSE_LINE_LOST, 1'b1, "dirty remote lines dropped");
      rm.hit(cut ? "sock_link_cut" : "sock_link_disabled");
    end

    // Every remote request now ends in an error completion, local ones
    // are served. The pool alternates homes, so each kind takes a pair of
    // lines, one of each home, and a DMA pair reads one line and writes the
    // other, the other way round in the next round.
    foreach (env.side[s]) begin
      cz_tb_op ops[$];
      foreach (pool[i]) begin
        int t;
        t = (i + round) % tiles;
        case ((i / 2 + s + round) % 4)
          0: ops.push_back(start(s, t, OP_LOAD, pool[i]));
          1: ops.push_back(start(s, t, OP_STORE, pool[i]));
          2: ops.push_back(start_amo(s, t, pool[i]));
          default: dma_burst(s, pool[i], (i + round) % 2, (i / 8) % 2);
        endcase
      end
      wait_all(ops);
    end
    env.wait_idle();

    // A line given with an error has no owner in the proxy directory, so
    // its PutM is a stale one, acknowledged with nothing counted in LOST
    foreach (env.side[s]) begin
      if (env.side[s].junk_putms > junk_before[s]) rm.hit("sock_err_fill_putm_not_lost");
      expect_link_err(s, cut || s != off, 0,
                      env.side[s].err_completions + env.side[s].err_dma - errors_before[s],
                      dirty[s], "after error completions");
    end
    if (cut) env.phy.cut = 1'b0;
    env.link_up();
    foreach (env.side[s]) env.side[s].start_random(cfg.ops, pool);
    env.wait_idle();
    rm.hit("sock_link_down_round");
  end
  env.finish();
endtask

// Training, LinkDown, a time-out, mismatches, rule violations, flits in the
// first cycles after a reset and SOCKET writes while enabled
task t_link();
  cz_line_t pool[$];
  logic [31:0] word;
  bit ok;
  int dirty[2];
  env.boot(2);
  foreach (env.side[s]) env.side[s].irq_allowed = 1'b1;
  line_pool(cfg.lines, -1, pool);

  // SOCKET cannot change while ENABLE is 1
  env.side[0].apb.write(REG_SOCKET, env.side[0].socket_word(2, 40), 1'b1);
  env.side[0].apb.read_check(REG_SOCKET, 32'h0000_2f02);
  rm.hit("sock_socket_write_refused_enabled");

  // LinkDown: ENABLE = 0 at socket 1 takes socket 0 down with reason 2
  clear_all_errors();
  link_off(1, 1'b0);
  expect_link_err(0, 1, 0, 0, 0, "LinkDown");
  expect_link_err(1, 0, 0, 0, 0, "local disable");
  expect_record(0, corner, ERR_LINK, int'(LINKERR_DOWN), "LinkDown");
  expect_cause(1, CAUSE_LINK, 1'b0, "local disable");

  // Values SOCKET refuses even while disabled
  env.side[1].apb.write(REG_SOCKET, env.side[1].socket_word(0, 47), 1'b1);
  env.side[1].apb.write(REG_SOCKET, env.side[1].socket_word(3, 47), 1'b1);
  env.side[1].apb.write(REG_SOCKET, env.side[1].socket_word(2, 14), 1'b1);
  env.side[1].apb.write(REG_SOCKET, env.side[1].socket_word(2, 48), 1'b1);
  env.side[1].apb.read_check(REG_SOCKET, 32'h0001_2f02);
  env.link_up();
  traffic_round(pool);

  // Time-out: the PHY is cut, both ends go down after 64 silent cycles.
  // Each socket holds at least one remote line in M, whose data its end
  // drops and counts in LOST as it flushes.
  foreach (env.side[s]) store(s, 0, new_line(1 - s));
  clear_all_errors();
  foreach (env.side[s]) dirty[s] = env.side[s].dirty_remote_lines();
  rm.note($sformatf("cut with %0d and %0d remote lines in M", dirty[0], dirty[1]));
  link_off(0, 1'b1);
  foreach (env.side[s]) begin
    expect_link_err(s, 1, 0, 0, dirty[s], "time-out");
    expect_record(s, corner, ERR_LINK, int'(LINKERR_TIMEOUT), "time-out");
    expect_cause(s, CAUSE_LINE_LOST, dirty[s] > 0, "time-out");
    if (dirty[s] > 0) rm.hit("sock_timeout_lost");
  end
  env.phy.cut = 1'b0;
  env.link_up();
  traffic_round(pool);

  // Another SOCK_BIT at socket 1: both ends stay in TRAINING with MISMATCH
  clear_all_errors();
  link_off(0, 1'b0);
  env.side[1].enable_link(1'b0);
  env.side[1].apb.write(REG_SOCKET, env.side[1].socket_word(2, 40));
  env.side[1].apb.commit(tiles);
  clear_all_errors();
  fork
    env.side[0].enable_link(1'b1);
    env.side[1].enable_link(1'b1);
  join
  env.wait_cycles(200);
  foreach (env.side[s]) begin
    env.side[s].read_link(state_seen[s], word);
    if (word[1:0] != 2'(LINK_TRAINING) || !word[2]) begin
      rm.error(
          $sformatf(
          "socket %0d LINK_STATUS %h with another SOCK_BIT, expected TRAINING and MISMATCH", s, word
          ));
    end
    expect_link_err(s, 0, 1, 0, 0, "SOCK_BIT mismatch");
    expect_record(s, corner, ERR_LINK, int'(LINKERR_MISMATCH), "SOCK_BIT mismatch");
  end
  rm.hit("sock_link_mismatch_sock_bit");
  env.side[1].enable_link(1'b0);
  env.side[1].wait_state(4'b0001, 2000, ok, word);
  env.side[1].apb.write(REG_SOCKET, env.side[1].socket_word(2, cfg.sock_bit));
  env.side[1].apb.commit(tiles);
  env.link_up();
  traffic_round(pool);

  // Rule violations planted into socket 0: a data flit outside a packet,
  // then a head of an unknown kind
  for (int violation = 0; violation < 2; violation++) begin
    cz_flit_t flit;
    cz_sock_hdr_t header;
    env.flush();
    clear_all_errors();
    foreach (env.side[s]) begin
      env.side[s].set_phase(PHASE_MOVING);
      env.side[s].mark_lost_candidates(env.side[1-s]);
    end
    header = '0;
    header.kind = violation == 0 ? 4'(RSP_DATA) : 4'hf;
    flit = '0;
    flit.head = violation == 1;
    flit.tail = 1'b1;
    flit.payload = PAYLOAD_W'(header);
    env.phy.plant_class[1] = violation == 0 ? SCLASS_RSP : SCLASS_REQ;
    env.phy.plant_flit[1] = flit;
    env.phy.plant[1] = 1'b1;
    fork
      env.wait_closed(0);
      env.wait_closed(1);
    join
    env.wait_idle(20000, "flush after a rule violation");
    rm.settle_lost();
    expect_link_err(0, 1, 1, 0, 0, "rule violation");
    expect_record(0, corner, ERR_LINK, int'(LINKERR_RULE), "rule violation");
    expect_link_err(1, 1, 0, 0, 0, "LinkDown after the other end's violation");
    rm.hit("sock_link_rule_violation");
    env.link_up();
    traffic_round(pool);
  end

  // Flits of every class reach socket 1 through its reset and its first
  // cycles after it, and are dropped without a credit or an error
  for (int same_strap = 0; same_strap < 2; same_strap++) begin
    env.flush();
    clear_all_errors();
    foreach (env.side[s]) env.side[s].set_phase(PHASE_MOVING);
    env.side[1].reset_left = 20;
    if (same_strap == 1) env.phy.strap[1] = 1'b0;
    env.wait_cycles(2);
    fork
      plant_through_reset(1);
    join_none
    env.side[1].wait_reset_done();
    env.side[1].read_link(state_seen[1], word);
    if (word != 32'h0) rm.error($sformatf("socket 1 LINK_STATUS %h just after reset", word));
    env.side[1].apb.write(REG_SOCKET, env.side[1].socket_word(2, cfg.sock_bit));
    env.wait_cycles(20);
    env.side[1].rebase_home_lines();
    env.side[1].configure(2);
    if (same_strap == 1) begin
      // Both sockets call themselves socket 0
      env.side[1].enable_link(1'b1);
      env.wait_cycles(300);
      foreach (env.side[s]) begin
        env.side[s].read_link(state_seen[s], word);
        if (word[1:0] != 2'(LINK_TRAINING) || !word[2]) begin
          rm.error(
              $sformatf(
              "socket %0d LINK_STATUS %h with equal straps, expected TRAINING and MISMATCH", s, word
              ));
        end
      end
      expect_record(1, corner, ERR_LINK, int'(LINKERR_MISMATCH), "equal straps");
      rm.hit("sock_link_mismatch_strap");
      env.side[1].reset_left = 20;
      env.wait_cycles(2);
      env.phy.strap[1] = 1'b1;
      env.side[1].wait_reset_done();
      env.side[1].configure(2);
      clear_all_errors();
      env.wait_cycles(20);
    end
    env.link_up();
    expect_link_err(1, 0, 0, 0, 0, "flits through reset");
    expect_cause(1, CAUSE_LINK, 1'b0, "flits through reset");
    expect_cause(1, 2, 1'b0, "flits through reset");
    rm.hit("sock_link_flit_first_cycle");
    traffic_round(pool);
  end
  env.finish();
endtask

// Plant a REQ head, an RSP head and a LinkInit into a socket every cycle
// of its reset and of the first four cycles after it
task plant_through_reset(int s);
  int after;
  int n;
  after = 0;
  n = 0;
  while (after < 4) begin
    cz_flit_t flit;
    cz_sock_hdr_t header;
    cz_sock_ctrl_t ctrl;
    header = '0;
    header.line = cz_line_t'(n + 1);
    flit = '0;
    flit.head = 1'b1;
    flit.tail = 1'b1;
    case (n % 3)
      0: begin
        header.kind = 4'(REQ_GETS);
        flit.payload = PAYLOAD_W'(header);
        env.phy.plant_class[1-s] = SCLASS_REQ;
      end
      1: begin
        header.kind = 4'(RSP_UNBLOCK);
        flit.payload = PAYLOAD_W'(header);
        env.phy.plant_class[1-s] = SCLASS_RSP;
      end
      default: begin
        ctrl = '0;
        ctrl.kind = 4'(CTRL_INIT);
        ctrl.ack = 1'b1;
        ctrl.socket = 1'(1 - s);
        ctrl.sock_bit = 6'(cfg.sock_bit);
        flit.payload = PAYLOAD_W'(ctrl);
        env.phy.plant_class[1-s] = SCLASS_CTRL;
      end
    endcase
    env.phy.plant_flit[1-s] = flit;
    env.phy.plant[1-s] = 1'b1;
    n++;
    env.wait_cycles(1);
    if (!env.side[s].in_reset) after++;
  end
  rm.hit("sock_flits_planted_through_reset");
endtask

// Traffic between the steps of a test, none with +ops=0
task traffic_round(cz_line_t pool[$]);
  if (cfg.ops == 0) return;
  foreach (env.side[s]) env.side[s].start_random(cfg.ops / 4 + 1, pool);
  env.wait_idle();
endtask

// Design review 17: one socket resets in the middle of traffic. Lines homed
// in the socket that stays up keep their values except those lost with
// the reset socket, which are logged; the link comes back and traffic
// crosses it again. The socket that stays up uses only its own lines, so
// no copy of a line of the reset socket survives in it (the open issue).
task t_reset();
  env.boot(2);
  foreach (env.side[s]) env.side[s].irq_allowed = 1'b1;
  for (int round = 0; round < cfg.rounds; round++) begin
    int r;
    int h;
    cz_line_t shared[$];
    cz_line_t own[$];
    cz_line_t all[$];
    cz_tb_op first[$];
    r = 1 - round % 2;
    h = 1 - r;
    line_pool(cfg.lines, h, shared);
    line_pool(cfg.lines / 2 + 1, r, own);
    all = {shared, own};
    env.flush();
    clear_all_errors();
    env.side[h].start_random(cfg.ops, shared);
    env.side[r].start_random(cfg.ops, all);
    env.wait_cycles(1500 + round * 311);

    // Reset in mid-traffic; first-cycle requests wait at the L2 ports
    env.side[r].reset_left = 30;
    env.side[h].set_phase(PHASE_MOVING);
    env.wait_cycles(2);
    env.side[r].rebase_home_lines();
    env.side[r].mark_lost_candidates(env.side[h]);
    env.side[r].mark_asked_candidates(env.side[h]);
    foreach (rm.lost_pending[line]) rm.frozen[line] = 1'b1;
    rm.note($sformatf(
            "socket %0d reset, %0d lines of socket %0d may be lost", r, rm.lost_pending.size(), h));
    foreach (env.side[r].l2[t]) first.push_back(start(r, t, OP_LOAD, stable_line(r)));

    // The socket that stays up closes the link and keeps running
    env.wait_closed(h);
    env.side[h].set_phase(PHASE_DOWN);
    env.side[h].stop_random();
    env.wait_cycles(200);
    while (!env.side[h].l2_idle()) env.wait_cycles(10);
    rm.settle_lost();
    rm.frozen.delete();
    expect_link_err(h, 1, 0, 0, 0, "reset of the other socket");
    expect_cause(h, CAUSE_LINK, 1'b1, "reset of the other socket");
    expect_record(h, corner, ERR_LINK, -1, "reset of the other socket");

    // Every lost line is read back at home and logged there
    begin
      cz_tb_op ops[$];
      int lost;
      lost = 0;
      foreach (rm.lost_found[line]) begin
        ops.push_back(start(h, lost % tiles, OP_LOAD, line));
        lost++;
      end
      wait_all(ops);
      if (lost > 0) expect_cause(h, CAUSE_LINE_LOST, 1'b1, "lines lost with the reset socket");
      rm.note($sformatf("%0d lines lost with socket %0d", lost, r));
      rm.lost_found.delete();
    end

    // Boot the reset socket, bring the link up and cross it again
    env.side[r].configure(2);
    env.link_up();
    wait_all(first);
    env.side[h].start_random(cfg.ops, all);
    env.side[r].start_random(cfg.ops, all);
    env.wait_idle();
    rm.hit("sock_reset_round");
  end
  env.finish();
endtask

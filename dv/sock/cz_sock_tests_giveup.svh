// Give-ups against snoops, snoops behind local transactions and coarse
// entries that include the other socket

// Give-up of round: 0 PutE, 1 PutM, 2 Downgrade
function int giveup_kind(int which);
  case (which)
    0: return int'(REQ_PUTE);
    1: return int'(REQ_PUTM);
    default: return int'(REQ_DOWNGRADE);
  endcase
endfunction

// The home socket's request that snoops the giving socket: 0 load
// (FwdGetS), 1 store (FwdGetM), 2 AMO and 3 full DMA write (Recall)
function cz_tb_op home_snoop(int h, int which, cz_line_t line);
  case (which)
    0: return start(h, 0, OP_LOAD, line);
    1: return start(h, 0, OP_STORE, line);
    2: return start_amo(h, 0, line);
    default: return null;
  endcase
endfunction

// Socket r gives up X (PutE, PutM or the Downgrade of a local GetS) while
// the home socket's request snoops it, and a request of socket r that needs
// the home follows at once and must be held until the RemoteAck. The link
// delay (+link_extra) gives the crossing a window, and the round's offset
// sweeps the snoop across it. The link model checks the hold for every
// line, and the watch shows the crossing and the snoop that was sent.
task t_giveup_snoop();
  env.boot(2);
  for (int round = 0; round < cfg.rounds; round++) begin
    int h;
    int r;
    int giveup;
    int snoop;
    int kind;
    cz_line_t x;
    cz_tb_op ops[$];
    cz_tb_op held;
    longint unsigned held_at;
    int snoop_kinds[3];
    snoop_kinds = '{int'(SNP_FWDGETS), int'(SNP_FWDGETM), int'(SNP_RECALL)};
    giveup = round % 3;
    snoop = (round / 3) % 4;
    h = (round / 12) % 2;
    r = 1 - h;
    kind = giveup_kind(giveup);
    x = new_line(h);

    // Socket r takes the line in E or M
    if (giveup == 0) load(r, 0, x, FILL_E);
    else store(r, 0, x, FILL_M);
    watch(x);

    // The give-up, the snoop after the round's offset, and the request
    // that must wait for the RemoteAck
    if (giveup == 2) ops.push_back(start(r, 1, OP_LOAD, x));
    else ops.push_back(start(r, 0, OP_EVICT, x));
    env.wait_cycles(round * 7 % (cfg.link_extra + 16));
    if (snoop == 3) dma_burst(h, x, 1'b1);
    else ops.push_back(home_snoop(h, snoop, x));
    env.wait_cycles(2);
    held_at = env.phy.cycle;
    held = start(r, 2 % tiles, giveup == 2 ? OP_STORE : OP_LOAD, x);
    ops.push_back(held);
    wait_all(ops);
    env.side[h].dma.wait_idle();
    env.wait_cycles(4 * int'(env.link_delay) + 4 * cfg.link_extra);

    // The home snooped for data that only the give-up held. After a PutE or
    // PutM reached the home no snoop would follow, and after a Downgrade
    // no forward would.
    rm.note($sformatf(
            "round %0d line %h: give-up %0d sent %0d in %0d, snoops sent %0d %0d %0d %0d, ack in %0d",
            round,
            x,
            kind,
            env.phy.watch_sent[r][int'(SCLASS_REQ)][kind],
            env.phy.watch_first_in[r][int'(SCLASS_REQ)][kind],
            env.phy.watch_sent[h][int'(SCLASS_SNP)][SNP_FWDGETS],
            env.phy.watch_sent[h][int'(SCLASS_SNP)][SNP_FWDGETM],
            env.phy.watch_sent[h][int'(SCLASS_SNP)][SNP_INV],
            env.phy.watch_sent[h][int'(SCLASS_SNP)][SNP_RECALL],
            env.phy.watch_first_in[h][int'(SCLASS_RSP)][RSP_ACK]
            ));
    foreach (snoop_kinds[i]) begin
      if (env.phy.watch_sent[h][int'(SCLASS_SNP)][snoop_kinds[i]] != 0 &&
          env.phy.watch_sent[r][int'(SCLASS_REQ)][kind] != 0 &&
          (snoop_kinds[i] != int'(SNP_RECALL) || kind != int'(REQ_DOWNGRADE)))
        rm.hit($sformatf("sock_giveup_%0d_met_snoop_%0d", kind, snoop_kinds[i]));
    end

    // The request left its socket only after the RemoteAck, if at all
    if (env.phy.watch_first_in[h][int'(SCLASS_RSP)][RSP_ACK] > held_at) begin
      for (int req = 0; req < 3; req++) begin
        if (env.phy.watch_sent[r][int'(SCLASS_REQ)][req] > held_at)
          rm.hit($sformatf("sock_request_held_behind_giveup_%0d", kind));
      end
    end
    env.phy.watch_on = 1'b0;
    ops.delete();

    // The line is whole at both sockets afterwards
    load(h, 1, x);
    load(r, 1, x);
    rm.hit("sock_giveup_snoop_round");
  end
  env.finish();
endtask

// The first cycle in which a snoop of the watched line from socket h
// arrived, or 0
function longint unsigned first_snoop_in(int h);
  longint unsigned first;
  first = 0;
  for (int s = 0; s < 5; s++) begin
    longint unsigned seen;
    seen = env.phy.watch_first_in[h][int'(SCLASS_SNP)][s];
    if (seen != 0 && (first == 0 || seen < first)) first = seen;
  end
  return first;
endfunction

// A transaction that stays inside socket r (a GetM served by the local
// owner) while the home socket's request snoops socket r. The snoop waits
// behind it, and both complete with the data the reference model gives.
task t_snoop_behind_local();
  env.boot(2);
  for (int round = 0; round < cfg.rounds; round++) begin
    int h;
    int r;
    int snoop;
    cz_line_t x;
    cz_tb_op ops[$];
    cz_tb_op local_op;
    longint unsigned local_start;
    longint unsigned local_done;
    longint unsigned snooped;
    h = round % 2;
    r = 1 - h;
    snoop = (round / 2) % 3;
    x = new_line(h);
    store(r, 0, x, FILL_M);
    watch(x);

    // The snoop needs about twice as long to reach socket r as the local
    // GetM takes, so the home's request starts first
    ops.push_back(home_snoop(h, snoop, x));
    env.wait_cycles(round * 5 % 60);
    local_start = env.phy.cycle;
    local_op = start(r, 1, OP_STORE, x);
    ops.push_back(local_op);
    env.wait_op(local_op);
    local_done = env.phy.cycle;
    wait_all(ops);

    // The snoop reached socket r while its local GetM was running, and the
    // GetM went over the link only after the snoop had taken the line
    snooped = first_snoop_in(h);
    if (snooped > local_start && snooped < local_done) rm.hit("sock_snoop_during_local_getm");
    if (env.phy.watch_sent[r][int'(SCLASS_REQ)][REQ_GETM] != 0 &&
        (snooped == 0 || env.phy.watch_sent[r][int'(SCLASS_REQ)][REQ_GETM] < snooped)) begin
      rm.error($sformatf(
               "round %0d: socket %0d sent the GetM of line %h, which it owned, over the link",
               round,
               r,
               x
               ));
    end
    env.phy.watch_on = 1'b0;
    load(r, 0, x);
    rm.hit("sock_snoop_behind_local_round");
  end
  env.finish();
endtask

// Tiles of both sockets share X, more than a pointer entry holds, so the
// home's entry is coarse with the other socket's bit. A remote Upgrade is
// granted without data, a home GetM invalidates the other socket, and a
// remote GetM from a tile without a copy invalidates everyone.
task t_coarse_remote();
  env.boot(2);
  for (int round = 0; round < cfg.rounds; round++) begin
    int h;
    int r;
    cz_line_t x;
    h = round % 2;
    r = 1 - h;
    x = new_line(h);
    for (int step = 0; step < 4; step++) begin
      cz_tb_op ops[$];
      for (int t = 0; t < tiles - 2; t++) ops.push_back(start(h, t, OP_LOAD, x));
      wait_all(ops);
      ops.delete();
      load(r, 0, x);
      load(r, 1, x);
      case (step)
        0: begin
          store(r, 0, x, FILL_UPGRADE);
          rm.hit("sock_coarse_remote_upgrade");
        end
        1: begin
          store(h, tiles - 1, x, FILL_M);
          rm.hit("sock_coarse_home_getm");
        end
        2: begin
          store(r, 3 % tiles, x, FILL_M);
          rm.hit("sock_coarse_remote_getm");
        end
        default: begin
          load(h, tiles - 1, x, FILL_S);
          store(r, 1, x, FILL_UPGRADE);
          rm.hit("sock_coarse_remote_upgrade_after_gets");
        end
      endcase
      foreach (env.side[s]) begin
        foreach (env.side[s].l2[t]) begin
          bit writer;
          writer = (step == 0 && s == r && t == 0) || (step == 1 && s == h && t == tiles - 1) ||
              (step == 2 && s == r && t == 3 % tiles) || (step == 3 && s == r && t == 1);
          expect_state(s, t, x, writer ? L2_STATE_M : L2_STATE_I, $sformatf("coarse step %0d", step
                       ));
        end
      end
    end
    rm.hit("sock_coarse_remote_round");
  end
  env.finish();
endtask

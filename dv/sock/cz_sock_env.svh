// Both sockets, the PHY model and the end checks
class cz_sock_env;
  int unsigned k;
  int unsigned tiles;
  int unsigned link_delay;
  cz_sock_cfg cfg;
  cz_sock_ref rm;
  cz_sock_side side[2];
  cz_tb_memory initial_values;
  virtual cz_sock_phy_if phy;
  longint unsigned cycle;
  longint unsigned salt;
  int phy_errors_seen[2];
  int hold_errors_seen[2];

  function new(int unsigned k, int unsigned link_delay, cz_sock_cfg cfg,
               virtual cz_sock_phy_if phy);
    this.k = k;
    this.tiles = k * k;
    this.link_delay = link_delay;
    this.cfg = cfg;
    this.phy = phy;
    // Both memories and the golden memory start from one pattern
    salt = 64'h5eed_0000_0000_0000 ^ longint'($urandom);
    initial_values = new(salt);
    rm = new(k, cfg, initial_values);
    phy.stall_permille = cfg.link_stall;
    phy.extra_delay = cfg.link_extra;
  endfunction

  function void attach(int s, virtual cz_tb_ctl_if ctl,
                       virtual cz_tb_axi_if #(1'b1) mem_vif[NUM_BRIDGES],
                       virtual cz_tb_axi_if #(1'b0) dma_vif, virtual cz_tb_apb_if apb_vif);
    cz_tb_memory mem;
    mem = new(salt);
    side[s] = new(s, k, cfg, rm, mem, ctl, mem_vif, dma_vif, apb_vif);
    side[s].phy = phy;
    rm.side[s] = side[s];
    rm.home_mem[s] = mem;
  endfunction

  function int errors();
    return rm.errors;
  endfunction

  // The cycle loop; both sockets run on one clock
  task run();
    foreach (side[s]) begin
      side[s].apb.drive_idle();
      side[s].dma.drive_idle();
      foreach (side[s].l2[t]) side[s].l2[t].drive_idle();
      foreach (side[s].bridge[b]) side[s].bridge[b].drive_idle();
      side[s].ctl.rst_n <= 1'b0;
    end
    forever begin
      @(posedge side[0].ctl.clk);
      cycle++;
      rm.cycle = cycle;
      foreach (side[s]) side[s].step(cycle);
      for (int d = 0; d < 2; d++) begin
        if (phy.rule_errors[d] != phy_errors_seen[d]) begin
          phy_errors_seen[d] = phy.rule_errors[d];
          rm.error($sformatf("socket %0d broke a link rule (%0d so far)", d, phy.rule_errors[d]));
        end
        if (phy.hold_errors[d] != hold_errors_seen[d]) begin
          hold_errors_seen[d] = phy.hold_errors[d];
          rm.error($sformatf(
                   "socket %0d sent a request ahead of its give-up's RemoteAck (%0d so far)",
                   d,
                   phy.hold_errors[d]
                   ));
        end
      end
      if (cycle > cfg.max_cycles) begin
        rm.report();
        $fatal(1, "cycle watchdog: test still running after %0d cycles", cfg.max_cycles);
      end
    end
  endtask

  task wait_cycles(int n);
    repeat (n) @(posedge side[0].ctl.clk);
  endtask

  // Boot both sockets as firmware does; with two sockets wait for UP
  task boot(int sockets, bit check_figures = 1'b1);
    fork
      side[0].configure(sockets);
      side[1].configure(sockets);
    join
    if (sockets == 2) link_up(check_figures);
  endtask

  task link_up(bit check_figures = 1'b1);
    bit ok[2];
    logic [31:0] word[2];
    foreach (side[s]) side[s].set_phase(PHASE_MOVING);
    fork
      side[0].enable_link(1'b1);
      side[1].enable_link(1'b1);
    join
    // Each end is UP from its own read of UP, because a remote request that
    // reaches its proxy home after that must be served over the link
    fork
      begin
        side[0].wait_state(4'b1000, cfg.up_timeout, ok[0], word[0]);
        if (ok[0]) side[0].set_phase(PHASE_UP);
      end
      begin
        side[1].wait_state(4'b1000, cfg.up_timeout, ok[1], word[1]);
        if (ok[1]) side[1].set_phase(PHASE_UP);
      end
    join
    foreach (side[s]) begin
      if (!ok[s]) begin
        rm.error(
            $sformatf(
            "socket %0d link not UP after %0d cycles: LINK_STATUS %h", s, cfg.up_timeout, word[s]));
      end
    end
    // Credits come back one per cycle per class after UP, later by the
    // extra delay and the stalls of the link model
    wait_cycles(2 * int'(link_delay) + 80 + 2 * cfg.link_extra + (cfg.link_stall > 0 ? 256 : 0));
    if (check_figures) begin
      fork
        side[0].check_up_figures(link_delay);
        side[1].check_up_figures(link_delay);
      join
    end
    if (ok[0] && ok[1]) rm.hit("sock_link_up");
  endtask

  // Wait until a socket's end leaves UP and then has closed (DOWN or
  // TRAINING)
  task wait_closed(int s, longint unsigned timeout = 20000);
    bit ok;
    logic [31:0] word;
    side[s].wait_state(4'b0101, timeout, ok, word);
    if (!ok) rm.error($sformatf("socket %0d link did not close: LINK_STATUS %h", s, word));
    else rm.hit("sock_link_closed");
  endtask

  function bit idle();
    return side[0].idle() && side[1].idle();
  endfunction

  task wait_idle(int timeout = 200000, string what = "traffic");
    int quiet;
    int waited;
    quiet  = 0;
    waited = 0;
    while (quiet < 100 && waited < timeout) begin
      @(posedge side[0].ctl.clk);
      waited++;
      if (idle()) quiet++;
      else quiet = 0;
    end
    if (quiet < 100) begin
      rm.error($sformatf("%s did not drain within %0d cycles", what, timeout));
      dump_records();
      foreach (side[s]) begin
        foreach (side[s].l2[t]) begin
          foreach (side[s].l2[t].pend[line]) begin
            rm.note($sformatf(
                    "  socket %0d tile %0d waits on %s for line %h (%s) since cycle %0d",
                    s,
                    t,
                    side[s].l2[t].pend[line].req.name(),
                    line,
                    rm.choose(
                        rm.remote(s, line), "remote", "local"
                    ),
                    side[s].l2[t].pend[line].start
                    ));
          end
        end
      end
    end
  endtask

  task wait_op(cz_tb_op op, int timeout = 20000);
    int waited;
    waited = 0;
    while (!op.done && waited < timeout) begin
      @(posedge side[0].ctl.clk);
      waited++;
    end
    if (!op.done) begin
      rm.error($sformatf(
               "operation %s on line %h not done after %0d cycles", op.kind.name(), op.line, timeout
               ));
      dump_records();
    end
  endtask

  // Evict every line of every L2 of both sockets, then drain
  task flush();
    foreach (side[s]) begin
      side[s].stop_random();
      foreach (side[s].l2[t]) begin
        foreach (side[s].l2[t].st[line]) void'(side[s].l2[t].add_op(OP_EVICT, line));
      end
    end
    wait_idle(200000, "flush");
  endtask

  // Every touched line must still be free: a GetS to each from each socket
  task leak_check();
    cz_line_t lines[$];
    int n;
    foreach (rm.touched[line]) lines.push_back(line);
    n = 0;
    foreach (lines[i]) begin
      for (int s = 0; s < 2; s++) begin
        cz_sock_l2 l2;
        int t;
        if (side[s].sockets == 1 && rm.home_socket(lines[i]) != s) continue;
        t  = (i + s) % side[s].l2.size();
        l2 = side[s].l2[t];
        void'(l2.add_op(OP_LOAD, lines[i]));
        n++;
      end
    end
    wait_idle(200000, "tracker-leak check");
    rm.note($sformatf("tracker-leak check: %0d loads", n));
    flush();
  endtask

  // Once per test, after the first hang: the causes and the error record
  // of every node of both sockets, to tell the failure apart
  bit dumped;

  task dump_records();
    if (dumped) return;
    dumped = 1'b1;
    foreach (side[s]) begin
      logic [31:0] causes;
      logic [31:0] word;
      cz_link_state_e state;
      side[s].read_irq_status(causes);
      side[s].read_link(state, word);
      rm.note($sformatf("socket %0d: IRQ_STATUS %h LINK_STATUS %h", s, causes, word));
      for (int t = 0; t < int'(tiles); t++) begin
        logic [31:0] info;
        cz_line_t line;
        side[s].read_record(int'(tile_node(k, t)), info, line);
        if (info[0]) begin
          rm.note($sformatf(
                  "socket %0d node %0d: code %0d msg %0d count %0d line %h",
                  s,
                  tile_node(
                      k, t
                  ),
                  info[7:4],
                  info[12:8],
                  info[31:16],
                  line
                  ));
        end
      end
    end
  endtask

  // End of every test
  task finish();
    flush();
    leak_check();
    rm.settle_lost();
    rm.check_images();
    rm.final_checks();
    foreach (side[s]) begin
      int fills;
      int remote;
      fills  = 0;
      remote = 0;
      foreach (side[s].l2[t]) begin
        fills += side[s].l2[t].link_err_fills;
        remote += side[s].l2[t].remote_fills;
      end
      rm.note($sformatf(
              "socket %0d: %0d remote fills, %0d error completions, %0d DMA error answers, %0d resets",
              s,
              remote,
              fills,
              side[s].err_dma,
              side[s].resets
              ));
      rm.note($sformatf(
              "link from socket %0d: flits REQ %0d SNP %0d RSP %0d CTRL %0d, %0d packets cut by a LinkDown, %0d stalls, %0d held cycles, flits withheld up to %0d cycles",
              s,
              phy.flits[s][0],
              phy.flits[s][1],
              phy.flits[s][2],
              phy.flits[s][3],
              phy.cut_packets[s],
              phy.stalls[s],
              phy.held_cycles[s],
              phy.max_withheld[s]
              ));
      rm.note($sformatf(
              "give-ups from socket %0d: PutE %0d PutM %0d Downgrade %0d, %0d acknowledged",
              s,
              phy.kind_heads[s][int'(SCLASS_REQ)][REQ_PUTE],
              phy.kind_heads[s][int'(SCLASS_REQ)][REQ_PUTM],
              phy.kind_heads[s][int'(SCLASS_REQ)][REQ_DOWNGRADE],
              phy.giveups_acked[s]
              ));
      // A stall or hold of the link model must never come near the far
      // end's time-out. The 32 cycles of a stall and the 16 beats that
      // may wait ahead of a flit are allowed.
      if (phy.max_withheld[s] > 48) begin
        rm.error($sformatf(
                 "the link model withheld flits of socket %0d for %0d cycles in a row",
                 s,
                 phy.max_withheld[s]
                 ));
      end
      if (phy.stalls[s] > 0) rm.hit("sock_link_stalled");
      if (phy.cut_packets[s] > 0) rm.hit("sock_packet_cut_by_link_down");
      if (phy.giveups_acked[s] > 0) rm.hit("sock_giveup_acked");
    end
    rm.report();
    rm.note($sformatf("%0d cycles, %0d errors", cycle, rm.errors));
  endtask
endclass

// Tests of requests that meet on a burst's page, the register block or a
// failed memory write
class cz_tb_tests_meet extends cz_tb_tests_dma;
  function new(cz_tb_env env);
    super.new(env);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1'b1;
    case (name)
      "dma_page_wrap": t_dma_page_wrap();
      "commit_traffic": t_commit_traffic();
      "write_err": t_write_err();
      "put_cross_victim": t_put_cross_victim();
      "err_record_traffic": t_err_record_traffic();
      "dir_dbe": t_dir_dbe();
      "dir_dbe_dma": t_dir_dbe_dma();
      "reset_pins": t_reset_pins();
      default: super.run_more(name, found);
    endcase
  endtask

  // Runs of a burst per line: a run is a stretch of consecutive beats in
  // one line, and the port reads or writes each run's line once
  function void runs_per_line(cz_tb_dma_xfer x, ref int runs[cz_line_t]);
    runs.delete();
    for (int n = 0; n < x.beats(); n++) begin
      cz_line_t line;
      line = x.beat_line(n);
      if (n > 0 && x.beat_line(n - 1) == line) continue;
      if (runs.exists(line)) runs[line]++;
      else runs[line] = 1;
    end
  endfunction

  // INCR bursts that run past their 4 KB page, which AXI forbids. The port
  // wraps them to the start of the page. A burst of 256 16-byte beats that
  // starts past the first chunk of its line comes back to that line, which
  // is then read or written a second time.
  task t_dma_page_wrap();
    // Offset in the page, AxSIZE and beats
    int shapes[6][3] = '{
        '{'h010, 4, 256},
        '{'hff0, 4, 2},
        '{'hff8, 4, 2},
        '{'hffc, 2, 4},
        '{'h840, 4, 256},
        '{'hfd0, 3, 12}
    };
    env.configure();
    for (int round = 0; round < 2; round++) begin
      foreach (shapes[s]) begin
        cz_line_t page;
        cz_line_t next;
        logic [PADDR_W-1:0] addr;
        int holder;
        page = new_line() & ~cz_line_t'(63);
        for (int i = 0; i < 64; i++) used[page+cz_line_t'(i)] = 1'b1;
        next = page + cz_line_t'(64);
        used[next] = 1'b1;
        addr = line_addr(page) + PADDR_W'(shapes[s][0]);

        // In the second round an L2 holds the page's first line in M, so
        // the wrapped beats meet a cached copy
        holder = -1;
        if (round == 1) begin
          holder = s % int'(env.tiles);
          store(holder, page, FILL_M);
        end
        page_wrap_burst(1'b1, addr, shapes[s][1], shapes[s][2], next);
        if (holder >= 0) expect_state(holder, page, L2_STATE_I, "DMA write wrapped over the page");
        page_wrap_burst(1'b0, addr, shapes[s][1], shapes[s][2], next);

        // The next page's first line, where the burst would have gone had it
        // not wrapped, still holds its old value
        dma_line_read(next);
        load(int'(env.tiles) - 1, page, FILL_E);
        evict(int'(env.tiles) - 1, page);
      end
    end
    env.finish();
  endtask

  // One wrapping burst. Every line gets one ReadOnce or one memory write per
  // run, the next page nothing, and the reference model checks the data.
  task page_wrap_burst(bit write, logic [PADDR_W-1:0] addr, int size, int beats, cz_line_t next);
    cz_tb_dma_xfer x;
    int runs[cz_line_t];
    int prior[cz_line_t];
    int prior_next;
    bit counts_ok;
    bit twice;
    string kind;
    kind = rm.choose(write, "write", "read");
    x = env.dma.new_xfer(write,
                         env.dma.make_ax(5'(beats % 32), addr, beats - 1, AXI_BURST_INCR, size));
    runs_per_line(x, runs);
    foreach (runs[line]) prior[line] = write ? rm.writes_of(line) : int'(readonce_count(line));
    prior_next = write ? rm.writes_of(next) : int'(readonce_count(next));
    if (write) env.dma.fill_random(x, beats < 200 ? 1'b1 : $urandom_range(1));
    env.dma.submit(x);
    env.dma.wait_xfer(x, 20000);
    env.wait_idle();

    counts_ok = 1'b1;
    twice = 1'b0;
    foreach (runs[line]) begin
      int seen;
      seen = (write ? rm.writes_of(line) : int'(readonce_count(line))) - prior[line];
      if (seen != runs[line]) begin
        counts_ok = 1'b0;
        rm.error(
            $sformatf(
            "DMA %s: line %h done %0d times, expected %0d", x.describe(), line, seen, runs[line]));
      end
      if (runs[line] == 2) twice = 1'b1;
    end
    if ((write ? rm.writes_of(next) : int'(readonce_count(next))) != prior_next) begin
      counts_ok = 1'b0;
      rm.error($sformatf("DMA %s reached line %h of the next page", x.describe(), next));
    end
    if (x.done && !x.dropped && counts_ok) begin
      rm.hit($sformatf("dma_page_wrap_%s", kind));
      if (twice) rm.hit($sformatf("dma_page_wrap_%s_first_line_twice", kind));
    end
  endtask

  // Commits of unchanged tables while L2 and DMA traffic runs. Before each
  // one the fault map is written again with the values it holds, and a remap
  // entry is changed, read back and restored, which the tiles never see.
  task t_commit_traffic();
    cz_line_t pool[$];
    int commits;
    int busy_commits;
    logic [63:0] live;
    logic [63:0] alive;
    env.configure();
    live  = env.node_mask(1'b1) & ~env.router_dead;
    alive = env.node_mask(1'b0) & ~env.router_dead;
    line_pool(cfg.lines, pool);
    start_random(cfg.ops, pool);
    dma_stop = 1'b0;
    commits = 0;
    busy_commits = 0;
    // The DMA bursts are a child of this block alone, so that wait fork
    // does not wait for the testbench's cycle loop
    fork
      begin
        fork
          if (!cfg.dma_expect_decerr) dma_random(pool, cfg.ops / 2, 8);
        join_none
        while (commits < 12 && !(env.l2_idle() && env.dma.idle())) begin
          int index;
          int pending;
          logic [31:0] home;
          logic [31:0] other;
          env.wait_cycles($urandom_range(300, 60));
          env.apb.write(env.apb.REG_ROUTER_ALIVE_LO, alive[31:0]);
          env.apb.write(env.apb.REG_ROUTER_ALIVE_HI, alive[63:32]);
          env.apb.write(env.apb.REG_TILE_LIVE_LO, live[31:0]);
          env.apb.write(env.apb.REG_TILE_LIVE_HI, live[63:32]);
          env.apb.write(env.apb.REG_LINK_FAULT_H_LO, env.east_failed[31:0]);
          env.apb.write(env.apb.REG_LINK_FAULT_V_LO, env.south_failed[31:0]);
          index = $urandom_range(63);
          home  = 32'(tile_node(env.k, rm.remap_tile[index]));
          other = 32'(tile_node(env.k, (rm.remap_tile[index] + 1) % int'(env.tiles)));
          env.apb.read_check(12'(env.apb.REG_REMAP + 4 * index), home);
          env.apb.write(12'(env.apb.REG_REMAP + 4 * index), other);
          env.apb.read_check(12'(env.apb.REG_REMAP + 4 * index), other);
          env.apb.write(12'(env.apb.REG_REMAP + 4 * index), home);

          // Requests waiting at the L2 ports and bursts at the DMA port
          pending = env.dma.outstanding(env.dma.rd_out) + env.dma.outstanding(env.dma.wr_out);
          foreach (env.l2[t]) pending += env.l2[t].pend.size();
          env.apb.commit(env.tiles);
          commits++;
          if (pending > 0) busy_commits++;
        end
        dma_stop = 1'b1;
        wait fork;
      end
    join
    env.wait_idle(cfg.max_cycles, "traffic across commits");
    rm.note($sformatf("%0d commits, %0d of them with requests outstanding", commits, busy_commits));
    if (busy_commits >= 6) rm.hit("commit_in_traffic");
    env.finish();
  endtask

  // Memory writes answered with SLVERR or DECERR behind a PutM, a dirty
  // copy-back, a directory victim's recall and an AMO. No L2 hears of the
  // error, the bridge logs it, and the line is read again from memory, which
  // the test's memory leaves as it was before the write.
  task t_write_err();
    int kinds;
    env.irq_allowed = 1'b1;
    env.configure();
    kinds = cfg.amo_expect_err ? 3 : 4;
    for (int round = 0; round < 3 * kinds; round++) begin
      int kind;
      int first;
      int second;
      int reader;
      int bridge;
      cz_line_t line;
      line_data_t old;
      line_data_t written;
      int writes;
      logic [31:0] info;
      string what;
      line_data_t old_of[cz_line_t];
      int writes_before[cz_line_t];
      kind   = round % kinds;
      what   = kind_name(kind);
      first  = round % int'(env.tiles);
      second = (round + 1) % int'(env.tiles);
      reader = (round + 2) % int'(env.tiles);
      env.apb.write(env.apb.REG_ERR_CLEAR, 32'h100);
      env.apb.write(env.apb.REG_IRQ_STATUS, 32'h3f);
      line   = new_line();
      bridge = rm.bridge_of(line);
      old    = env.mem.read(line);
      writes = rm.writes_of(line);

      case (kind)
        0: begin
          // PutM: home ends with no copy of the line
          store(first, line, FILL_M);
          written = env.l2[first].dat[line];
          env.bridge[bridge].fail_write[line] = 1'b1;
          evict(first, line);
        end
        1: begin
          // Copy-back of a line in M to a GetS: both tiles keep S
          store(first, line, FILL_M);
          written = env.l2[first].dat[line];
          env.bridge[bridge].fail_write[line] = 1'b1;
          load(second, line, FILL_S);
          expect_state(first, line, L2_STATE_S, "copy-back with a failed write");
        end
        2: begin
          // Seventeen lines of one directory set in M at one tile: the last
          // GetM recalls one of the others as a victim, whose data is lost
          cz_line_t mates[$];
          mates.push_back(line);
          for (int i = 1; i <= 16; i++) mates.push_back(set_mate(line, i));
          for (int i = 0; i < 16; i++) store(first, mates[i], FILL_M);
          foreach (mates[i]) begin
            if (i == 16) break;
            env.bridge[bridge].fail_write[mates[i]] = 1'b1;
            old_of[mates[i]] = env.mem.read(mates[i]);
            writes_before[mates[i]] = rm.writes_of(mates[i]);
          end
          store(first, mates[16], FILL_M);
          env.wait_idle();
          line = mates[16];
          for (int i = 0; i < 16; i++) begin
            if (env.bridge[bridge].fail_write.exists(mates[i])) begin
              env.bridge[bridge].fail_write.delete(mates[i]);
            end else begin
              line = mates[i];
            end
          end
          if (line == mates[16]) begin
            rm.error($sformatf("tile %0d: seventeen lines of one set, no victim written", first));
          end else begin
            old = old_of[line];
            writes = writes_before[line];
            written = '0;
            expect_state(first, line, L2_STATE_I, "victim with a failed write");
          end
          for (int i = 0; i < 16; i++) if (mates[i] != line) evict(first, mates[i]);
          evict(first, mates[16]);
          env.wait_idle();
        end
        default: begin
          // AMO on a line no cache holds: the answer does not wait for memory
          cz_tb_op op;
          env.bridge[bridge].fail_write[line] = 1'b1;
          op = env.l2[first].add_amo(line, AMO_ADD, 1'b1, 6'd0, 64'h1234);
          env.wait_op(op);
          if (op.fill_err || op.amo_old !== old[63:0]) begin
            rm.error($sformatf(
                     "line %h: AMO before a failed write: err %0b, old %h, expected %h",
                     line,
                     op.fill_err,
                     op.amo_old,
                     old[63:0]
                     ));
          end
        end
      endcase
      env.wait_idle();
      if (env.bridge[bridge].fail_write.exists(line)) begin
        rm.error($sformatf("line %h: no memory write after the %0s", line, what));
        env.bridge[bridge].fail_write.delete(line);
      end
      writes = rm.writes_of(line) - writes;
      expect_count($sformatf("line %h: memory writes after the %0s", line, what), writes, 1);

      // The bridge tile's record
      env.apb.write(env.apb.REG_RB_NODE, 32'(cz_bridge_node(env.k, 2'(bridge))));
      env.apb.read(env.apb.REG_ERR_INFO, info);
      if (info[0] !== 1'b1 || info[7:4] !== 4'(ERR_AXI) || info[12:8] !== 5'(MSG_MEMWRITE) ||
          info[31:16] !== 16'd1) begin
        rm.error($sformatf(
                 "line %h: bridge %0d ERR_INFO %h, expected one AXI error of a MemWrite",
                 line,
                 bridge,
                 info
                 ));
      end
      env.apb.read_check(env.apb.REG_ERR_LINE_LO, line[31:0]);
      env.apb.read_check(env.apb.REG_ERR_LINE_HI, 32'(line[LINE_W-1:32]));
      env.apb.read_check(env.apb.REG_IRQ_STATUS, 32'h1 << env.apb.CAUSE_AXI);
      summaries_after(32'h3f, 64'h1 << cz_bridge_node(env.k, 2'(bridge)));
      summaries_after(32'h0, 64'h0);
      summaries_after(32'h3f, 64'h1 << cz_bridge_node(env.k, 2'(bridge)));

      // A later read is served from memory with err clear. After the
      // copy-back the two sharers keep the data that memory lost.
      begin
        cz_tb_op op;
        int probed;
        op = start(reader, OP_LOAD, line, kind == 1 ? FILL_S : FILL_E);
        env.wait_op(op);
        probed = probes(first, line, PROBE_INV) + probes(first, line, PROBE_SHARE);
        if (op.fill_err) rm.error($sformatf("line %h: read after a failed write has err", line));
        if (env.l2[reader].dat[line] !== old) begin
          rm.error($sformatf(
                   "line %h: read after a failed %0s returned %h, memory holds %h",
                   line,
                   what,
                   env.l2[reader].dat[line],
                   old
                   ));
        end
        if (kind == 1) begin
          if (env.l2[first].dat[line] !== written || env.l2[second].dat[line] !== written) begin
            rm.error($sformatf("line %h: the sharers lost the copy-back's data", line));
          end
        end else if (kind != 2 && probed != 0) begin
          rm.error($sformatf("line %h: tile %0d probed after its PutM", line, first));
        end
        if (!op.fill_err && env.l2[reader].dat[line] === old) rm.hit({"write_err_", what});
      end
      evict(reader, line);
      evict(first, line);
      evict(second, line);
    end
    env.apb.write(env.apb.REG_ERR_CLEAR, 32'h100);
    env.apb.write(env.apb.REG_IRQ_STATUS, 32'h3f);
    env.wait_cycles(5);
    env.apb.read_check(env.apb.REG_ERR_PENDING_LO, 32'h0);
    if (env.apb.vif.irq !== 1'b0) rm.error("interrupt still high after clearing every cause");
    env.finish();
  endtask

  // IRQ_ENABLE written, then ERR_PENDING, STATUS.IRQ and the interrupt read
  // five cycles later
  task summaries_after(logic [31:0] enable, logic [63:0] pending);
    logic [31:0] status;
    env.apb.write(env.apb.REG_IRQ_ENABLE, enable);
    env.wait_cycles(5);
    env.apb.read_check(env.apb.REG_ERR_PENDING_LO, pending[31:0]);
    env.apb.read_check(env.apb.REG_ERR_PENDING_HI, pending[63:32]);
    env.apb.read(env.apb.REG_STATUS, status);
    if (status[env.apb.STATUS_IRQ] !== (pending != '0) || env.apb.vif.irq !== (pending != '0)) begin
      rm.error($sformatf(
               "IRQ_ENABLE %h: STATUS %h and o_irq %b, expected the interrupt %0s",
               enable,
               status,
               env.apb.vif.irq,
               rm.choose(
                   pending != '0, "high", "low"
               )
               ));
    end
    rm.hit("summary_after_irq_enable");
  endtask

  // A PutM crossing the recall of its line as a directory victim. The set
  // is full of lines that every tile shares, so tile 0's line in M, with a
  // single recall target, is the victim of tile 3's miss in the set. The
  // Put and the miss are swept over their offset. Whichever reaches home
  // first, the line is written to memory once, with tile 0's data.
  task t_put_cross_victim();
    cz_line_t base;
    int crossings;
    if (env.tiles < 4) $fatal(1, "put_cross_victim needs tiles 0 to 3");
    env.configure();
    base = new_line();
    fill_set(base, 1, DIR_WAYS - 1);
    crossings = 0;
    for (int offset = -12; offset <= 40; offset += 2) begin
      cz_line_t line;
      cz_line_t miss;
      cz_tb_op put;
      cz_tb_op other;
      int writes;
      line = set_mate(base, 100 + offset);
      miss = set_mate(base, 200 + offset);
      store(0, line, FILL_M);
      env.wait_idle();
      writes = rm.writes_of(line);
      if (offset < 0) begin
        other = start(3, OP_LOAD, miss, FILL_E);
        env.wait_cycles(-offset);
        put = start(0, OP_EVICT, line);
      end else begin
        put = start(0, OP_EVICT, line);
        env.wait_cycles(offset);
        other = start(3, OP_LOAD, miss, FILL_E);
      end
      env.wait_op(put);
      env.wait_op(other);
      env.wait_idle();
      writes = rm.writes_of(line) - writes;
      expect_count($sformatf("line %h: memory writes of a PutM meeting a recall", line), writes, 1);

      // The recall reached tile 0 after its L2 had handed over the Put
      foreach (env.l2[0].probe_log[i]) begin
        if (env.l2[0].probe_log[i].line == line && env.l2[0].probe_log[i].kind == PROBE_INV &&
            env.l2[0].probe_log[i].cycle > put.accept_cycle) begin
          crossings++;
          rm.hit("putm_crossing_victim_recall");
        end
      end
      evict(3, miss);
    end
    rm.note($sformatf("%0d PutMs crossed the recall of their line", crossings));
    env.finish();
  endtask

  // The bridge tiles' records read while memory errors keep arriving. A
  // record keeps its first error, so two reads of ERR_INFO around the line
  // words agree on all but COUNT, which only grows, and the line is one
  // that got an error at that bridge. Now and then the record is cleared.
  task t_err_record_traffic();
    cz_line_t pool[$];
    int pairs;
    env.irq_allowed = 1'b1;
    env.configure();
    line_pool(cfg.lines, pool);
    start_random(cfg.ops, pool);
    pairs = 0;
    while (!env.l2_idle()) begin
      int bridge;
      logic [31:0] node;
      logic [31:0] info_first;
      logic [31:0] info_again;
      logic [31:0] low;
      logic [31:0] high;
      cz_line_t line;
      bit known;
      bridge = $urandom_range(NUM_BRIDGES - 1);
      node   = 32'(cz_bridge_node(env.k, 2'(bridge)));
      env.apb.write(env.apb.REG_RB_NODE, node);
      env.apb.read(env.apb.REG_ERR_INFO, info_first);
      env.apb.read(env.apb.REG_ERR_LINE_LO, low);
      env.apb.read(env.apb.REG_ERR_LINE_HI, high);
      env.apb.read(env.apb.REG_ERR_INFO, info_again);
      if (info_first[0]) begin
        line = {high[9:0], low};
        pairs++;
        // VALID, CODE and MSG hold, COUNT only grows and LOST follows it
        if (info_again[12:4] !== info_first[12:4] || !info_again[0] ||
            info_again[31:16] < info_first[31:16] || info_again[1] !== (info_again[31:16] > 1)) begin
          rm.error($sformatf("node %0d: ERR_INFO %h, then %h", node, info_first, info_again));
        end
        if (info_first[7:4] !== 4'(ERR_AXI) ||
            (info_first[12:8] !== 5'(MSG_MEMREAD) && info_first[12:8] !== 5'(MSG_MEMWRITE))) begin
          rm.error($sformatf("node %0d: ERR_INFO %h, not a memory error", node, info_first));
        end
        known = rm.read_err_injected.exists(line) || rm.write_err_injected.exists(line);
        if (rm.bridge_of(line) != bridge || !known) begin
          rm.error($sformatf("node %0d: line %h had no error at bridge %0d", node, line, bridge));
        end
        if (pairs % 4 == 0) env.apb.write(env.apb.REG_ERR_CLEAR, node);
      end
    end
    env.wait_idle(cfg.max_cycles, "traffic with memory errors");
    rm.note($sformatf("%0d records read in traffic", pairs));
    if (pairs >= 10) rm.hit("err_record_read_in_traffic");
    cfg.mem_read_err  = 0;
    cfg.mem_write_err = 0;
    env.apb.write(env.apb.REG_ERR_CLEAR, 32'h100);
    env.apb.write(env.apb.REG_IRQ_STATUS, 32'h3f);
    env.finish();
  endtask

  function string kind_name(int kind);
    case (kind)
      0: return "putm";
      1: return "copyback";
      2: return "victim";
      default: return "amo";
    endcase
  endfunction

  // A double-bit error planted in the directory way of a line that one
  // tile holds in M or E, or that two tiles share. The owner then evicts
  // the line, or one sharer drops it and the other stores to it. The first
  // request to reach the set retires the way and is logged at home with its
  // own type and line. A Put that finds its way retired is acknowledged and
  // its data dropped, every later miss in the set gets an error fill, which
  // is not logged again, and a hit in another way of the set is served.
  // Reset clears the retired ways.
  task t_dir_dbe();
    cz_line_t retired[$];
    env.irq_allowed = 1'b1;
    env.configure();
    dir_watch = 1'b1;
    for (int round = 0; round < 9; round++) begin
      int kind;
      int first;
      int second;
      int reader;
      int home;
      int way;
      int bit_a;
      int bit_b;
      cz_node_t node;
      cz_line_t line;
      cz_line_t mates[$];
      cz_line_t mate;
      line_data_t old;
      int writes;
      cz_msg_e finder;
      cz_tb_op op;
      string what;
      kind   = round % 3;
      what   = dbe_kind_name(kind);
      first  = (round + round / 3) % int'(env.tiles);
      second = (first + 1) % int'(env.tiles);
      reader = (first + 2) % int'(env.tiles);
      home   = round % int'(env.tiles);
      node   = tile_node(env.k, home);
      do line = new_line(home); while (rm.in_retired_set(line));
      mates.delete();
      for (int i = 1; i <= 1 + round / 3; i++) begin
        mates.push_back(set_mate(line, i));
        used[mates[$]] = 1'b1;
      end
      mate = mates[0];
      env.apb.write(env.apb.REG_ERR_CLEAR, 32'h100);
      env.apb.write(env.apb.REG_IRQ_STATUS, 32'h3f);
      old = env.mem.read(line);
      writes = rm.writes_of(line);

      // Lines of the same set at a third tile, then the line itself
      foreach (mates[i]) load(reader, mates[i], FILL_E);
      case (kind)
        0: store(first, line, FILL_M);
        1: load(first, line, FILL_E);
        default: begin
          load(first, line, FILL_E);
          load(second, line, FILL_S);
        end
      endcase
      env.wait_idle();

      // Two bits of the line's entry flipped
      way = dir_way_of(home, line);
      if (way < 0) begin
        rm.error($sformatf(
                 "line %h: no way of set %0d at tile %0d holds it", line, dir_set_of(line), home));
        continue;
      end
      bit_a = $urandom_range(dir_entry_bits() - 1);
      do bit_b = $urandom_range(dir_entry_bits() - 1); while (bit_b == bit_a);
      dir_flip(home, line, way, bit_a);
      dir_flip(home, line, way, bit_b);
      env.wait_cycles(2);
      if (dir_flips.size() != 0) rm.error("planted directory bit flips not applied");
      rm.note($sformatf(
              "line %h (%0s): bits %0d and %0d of way %0d flipped at tile %0d",
              line,
              what,
              bit_a,
              bit_b,
              way,
              home
              ));
      rm.poison(line, "directory way retired");
      rm.retire_set(line);
      retired.push_back(line);

      case (kind)
        0: begin
          evict(first, line);
          finder = MSG_PUTM;
        end
        1: begin
          evict(first, line);
          finder = MSG_PUTE;
        end
        default: begin
          // The sharer's eviction is silent, so the Upgrade finds the error,
          // misses and gets FILL_M with err. The line then leaves by PutM.
          evict(second, line);
          op = start(first, OP_STORE, line, FILL_M);
          env.wait_op(op);
          if (!op.fill_err)
            rm.error($sformatf("line %h: Upgrade to a retired way without err", line));
          else rm.hit("dir_dbe_upgrade_err_fill");
          evict(first, line);
          finder = MSG_UPGRADE;
        end
      endcase
      env.wait_idle();
      dbe_record(node, line, finder, $sformatf("after the %0s", what));

      // The evicting tile's next request for the line completes, which it
      // cannot before home has acknowledged the Put. Then a miss for M.
      op = start(first, OP_LOAD, line, FILL_S);
      env.wait_op(op);
      dbe_fill(op, first, line);
      evict(first, line);
      op = start(second, OP_STORE, line, FILL_M);
      env.wait_op(op);
      dbe_fill(op, second, line);
      evict(second, line);
      env.wait_idle();

      // No memory write: the Put's data was dropped
      writes = rm.writes_of(line) - writes;
      expect_count($sformatf("line %h: memory writes after the %0s", line, what), writes, 0);
      if (env.mem.read(line) !== old) begin
        rm.error($sformatf("line %h: memory changed after the %0s to a retired way", line, what));
      end else if (kind == 0) begin
        rm.hit("dir_dbe_putm_dropped");
      end else if (kind == 1) begin
        rm.hit("dir_dbe_pute_acked");
      end

      // Another way of the set still hits, so the GetS is forwarded to the
      // reader and answered without err
      op = start(first, OP_LOAD, mate, FILL_S);
      env.wait_op(op);
      if (op.fill_err)
        rm.error($sformatf("line %h: hit in a set with a retired way got err", mate));
      else rm.hit("dir_dbe_hit_served");
      foreach (mates[i]) evict(reader, mates[i]);
      evict(first, mate);
      env.wait_idle();

      // The error fills logged nothing
      dbe_record(node, line, finder, $sformatf("after the misses that followed the %0s", what));
    end

    // Reset clears the retired ways, so each line is a plain miss again
    env.reset();
    env.configure();
    foreach (retired[i]) begin
      cz_tb_op op;
      int tile;
      line_data_t memory_data;
      tile = i % int'(env.tiles);
      memory_data = env.mem.read(retired[i]);
      op = start(tile, OP_LOAD, retired[i], FILL_E);
      env.wait_op(op);
      if (op.fill_err || env.l2[tile].dat[retired[i]] !== memory_data) begin
        rm.error($sformatf(
                 "line %h after reset: err %0b, data %h, memory %h",
                 retired[i],
                 op.fill_err,
                 env.l2[tile].dat[retired[i]],
                 memory_data
                 ));
      end else begin
        rm.hit("dir_dbe_cleared_by_reset");
      end
    end
    env.apb.read_check(env.apb.REG_IRQ_STATUS, 32'h0);
    env.finish();
  endtask

  // Home's record holds exactly the one double error, found by a request
  // of type msg for the line
  task dbe_record(cz_node_t node, cz_line_t line, cz_msg_e msg, string step);
    logic [31:0] info;
    env.apb.write(env.apb.REG_RB_NODE, 32'(node));
    env.apb.read(env.apb.REG_ERR_INFO, info);
    if (info !== {16'd1, 3'b0, 5'(msg), 4'(ERR_DIR_DBE), 4'b0001}) begin
      rm.error($sformatf(
               "line %h %0s: node %0d ERR_INFO %h, expected one DIR_DBE of a %s",
               line,
               step,
               node,
               info,
               msg.name()
               ));
    end
    env.apb.read_check(env.apb.REG_ERR_LINE_LO, line[31:0]);
    env.apb.read_check(env.apb.REG_ERR_LINE_HI, 32'(line[LINE_W-1:32]));
    env.apb.read_check(env.apb.REG_ERR_CAUSE, 32'h1 << (ERR_DIR_DBE - 1));
    env.apb.read_check(env.apb.REG_SBE_COUNT, 32'h0);
    env.apb.read_check(env.apb.REG_IRQ_STATUS, 32'h1 << (ERR_DIR_DBE - 1));
    env.apb.read_check(env.apb.REG_ERR_PENDING_LO, 32'(64'h1 << node));
    env.apb.read_check(env.apb.REG_ERR_PENDING_HI, 32'((64'h1 << node) >> 32));
    if (env.apb.vif.irq !== 1'b1) rm.error($sformatf("line %h %0s: interrupt low", line, step));
  endtask

  // A miss in a set with a retired way: the grant asked for, with err and
  // the four zero data flits that home sends
  function void dbe_fill(cz_tb_op op, int tile, cz_line_t line);
    if (!op.got_fill || !op.fill_err) begin
      rm.error($sformatf(
               "tile %0d line %h: miss in a set with a retired way without err", tile, line));
      return;
    end
    if (op.fill_kind == FILL_M) begin
      rm.hit("dir_dbe_getm_err_fill");
    end else if (env.l2[tile].dat[line] !== '0) begin
      rm.error($sformatf(
               "tile %0d line %h: error fill with data %h", tile, line, env.l2[tile].dat[line]));
    end else begin
      rm.hit("dir_dbe_gets_err_fill");
    end
  endfunction

  function string dbe_kind_name(int kind);
    case (kind)
      0: return "putm";
      1: return "pute";
      default: return "upgrade";
    endcase
  endfunction

  // A double-bit error planted in the directory way of a line that one tile
  // holds, found by the owner's PutE, by a DMA read or by a full-line DMA
  // write. Every DMA line that then misses in the set ends in SLVERR for its
  // run or burst, is logged once at node 0 as ERR_DMA and never at home, and
  // leaves memory untouched. Lines held in the set's other ways are read and
  // written as usual, and reset clears the retired ways.
  task t_dir_dbe_dma();
    cz_line_t retired[$];
    cz_line_t fresh_lines[$];
    cz_line_t wide_lines[$];
    int tiles;
    tiles = int'(env.tiles);
    env.irq_allowed = 1'b1;
    cfg.dma_err_strict = 1'b1;
    env.configure();
    dir_watch = 1'b1;
    clear_records();
    for (int round = 0; round < 9; round++) begin
      int kind;
      int home;
      int owner;
      int reader;
      int way;
      int bit_a;
      int bit_b;
      cz_node_t node;
      cz_line_t line;
      cz_line_t fresh;
      cz_line_t wide;
      cz_line_t first_mate;
      cz_line_t second_mate;
      cz_line_t misses[3];
      line_data_t kept[cz_line_t];
      int reads_before[cz_line_t];
      int writes_before[cz_line_t];
      cz_msg_e finder;
      cz_tb_dma_xfer x;
      string what;
      string step;

      // Homes 1 to 3 first, then node 0, where home and the I/O port share
      // one record
      kind   = (round + round / 3) % 3;
      home   = round < 6 ? 1 + round % 3 : 0;
      owner  = round % tiles;
      reader = (owner + 2) % tiles;
      node   = tile_node(env.k, home);
      what   = dbe_dma_kind_name(kind);
      step   = {"after the ", what};
      do line = new_line(home); while (!dbe_dma_line_ok(line));
      fresh = set_mate(line, 8);
      wide = set_mate(line, 9);
      first_mate = set_mate(line, 1);
      second_mate = set_mate(line, 2);
      for (int i = -1; i <= 1; i++) begin
        used[line+cz_line_t'(i)]  = 1'b1;
        used[fresh+cz_line_t'(i)] = 1'b1;
        used[wide+cz_line_t'(i)]  = 1'b1;
      end
      used[first_mate]  = 1'b1;
      used[second_mate] = 1'b1;

      // Two other lines of the set at the reader, then the line itself
      load(reader, first_mate, FILL_E);
      store(reader, second_mate, FILL_M);
      if (kind == 2) store(owner, line, FILL_M);
      else load(owner, line, FILL_E);
      env.wait_idle();

      misses = '{line, fresh, wide};
      foreach (misses[i]) begin
        kept[misses[i]] = env.mem.read(misses[i]);
        reads_before[misses[i]] = rm.reads_of(misses[i]);
        writes_before[misses[i]] = rm.writes_of(misses[i]);
      end

      // Two bits of the line's entry flipped
      way = dir_way_of(home, line);
      if (way < 0) begin
        rm.error($sformatf(
                 "line %h: no way of set %0d at tile %0d holds it", line, dir_set_of(line), home));
        continue;
      end
      bit_a = $urandom_range(dir_entry_bits() - 1);
      do bit_b = $urandom_range(dir_entry_bits() - 1); while (bit_b == bit_a);
      dir_flip(home, line, way, bit_a);
      dir_flip(home, line, way, bit_b);
      env.wait_cycles(2);
      if (dir_flips.size() != 0) rm.error("planted directory bit flips not applied");
      rm.note($sformatf(
              "line %h (%0s): bits %0d and %0d of way %0d flipped at tile %0d",
              line,
              what,
              bit_a,
              bit_b,
              way,
              home
              ));
      foreach (misses[i]) rm.poison(misses[i], "misses in a set with a retired directory way");
      rm.retire_set(line);
      retired.push_back(line);
      fresh_lines.push_back(fresh);
      wide_lines.push_back(wide);

      // The first request to reach the set retires the way
      case (kind)
        0: begin
          evict(owner, line);
          finder = MSG_PUTE;
        end
        1: begin
          dbe_dma_read(line - 1, 3, line, x);
          finder = MSG_READONCE;
        end
        default: begin
          dbe_dma_write(line - 1, 3, line, x);
          finder = MSG_WRITELINE;
        end
      endcase
      env.wait_idle();
      if (kind == 0) begin
        expect_record(node, ERR_DIR_DBE, finder, line, step);
        if (home != 0) expect_no_record(tile_node(env.k, 0), step);
        expect_summary(64'h1 << node, 32'h1 << (ERR_DIR_DBE - 1), step);
      end else begin
        logic [31:0] causes;
        causes = (32'h1 << (ERR_DIR_DBE - 1)) | (32'h1 << (ERR_DMA - 1));
        if (home == 0) begin
          // Home's report comes first and keeps the record. The port's is
          // counted and marked lost.
          expect_record(node, ERR_DIR_DBE, finder, line, step, 2, causes);
        end else begin
          expect_record(node, ERR_DIR_DBE, finder, line, step);
          if (kind == 1) expect_record(tile_node(env.k, 0), ERR_DMA, MSG_DATA, line, step);
          else expect_record(tile_node(env.k, 0), ERR_DMA, MSG_WRITEDONE, line, step);
        end
        expect_summary((64'h1 << node) | 64'h1, causes, step);
        if (kind == 1) rm.hit("dir_dbe_dma_read_found");
        else rm.hit("dir_dbe_dma_write_found");
        // The owner's Put misses as well, so a PutM's data is dropped
        evict(owner, line);
        env.wait_idle();
      end
      clear_records();

      // Misses, each with one record at node 0 and none at home
      if (kind != 1) begin
        dbe_dma_read(line - 1, 3, line, x);
        dbe_dma_logged(x, line, node);
      end
      x = env.dma.read_start(AXI_ID_W'($urandom), line_addr(fresh) + 48'h20, 3, AXI_BURST_INCR);
      dbe_dma_expect(x, fresh);
      dbe_dma_logged(x, fresh, node);
      dbe_dma_write(wide - 1, 3, wide, x);
      dbe_dma_logged(x, wide, node);
      x = env.dma.write_start(AXI_ID_W'($urandom), line_addr(line) + 48'd20, 1, AXI_BURST_INCR, 3,
                              1'b0);
      dbe_dma_expect(x, line);
      dbe_dma_logged(x, line, node);

      // Memory: the other lines of each burst written, the misses untouched
      env.wait_idle();
      dbe_dma_written(wide - 1);
      dbe_dma_written(wide + 1);
      if (kind == 2) begin
        dbe_dma_written(line - 1);
        dbe_dma_written(line + 1);
      end
      foreach (misses[i]) begin
        cz_line_t miss;
        int reads;
        int writes;
        miss   = misses[i];
        reads  = rm.reads_of(miss) - reads_before[miss];
        writes = rm.writes_of(miss) - writes_before[miss];
        if (env.mem.read(miss) !== kept[miss]) begin
          rm.error($sformatf("line %h: memory changed by misses beside a retired way", miss));
        end
        expect_count($sformatf("line %h: memory reads after the misses", miss), reads, 0);
        expect_count($sformatf("line %h: memory writes after the misses", miss), writes, 0);
      end
      rm.hit("dir_dbe_dma_memory_untouched");

      // Hits in the other ways. Reads leave the reader's copies as they
      // were, writes take them away.
      x = env.dma.read_start(AXI_ID_W'($urandom), line_addr(first_mate), 3, AXI_BURST_INCR);
      dbe_dma_served(x);
      expect_state(reader, first_mate, L2_STATE_E, "DMA read hit beside a retired way");
      x = env.dma.read_start(AXI_ID_W'($urandom), line_addr(second_mate) + 48'h18, 4,
                             AXI_BURST_INCR, 3);
      dbe_dma_served(x);
      expect_state(reader, second_mate, L2_STATE_M, "DMA read hit beside a retired way");
      rm.hit("dir_dbe_dma_read_hit_served");
      x = env.dma.write_start(AXI_ID_W'($urandom), line_addr(first_mate), 3, AXI_BURST_INCR);
      dbe_dma_served(x);
      expect_state(reader, first_mate, L2_STATE_I, "DMA full-line write hit beside a retired way");
      x = env.dma.write_start(AXI_ID_W'($urandom), line_addr(second_mate) + 48'd8, 2,
                              AXI_BURST_INCR, 3, 1'b0);
      dbe_dma_served(x);
      expect_state(reader, second_mate, L2_STATE_I, "DMA partial write hit beside a retired way");
      env.wait_idle();
      dbe_dma_written(first_mate);
      dbe_dma_written(second_mate);
      rm.hit("dir_dbe_dma_write_hit_served");
      expect_no_record(node, "after the DMA hits");
      expect_no_record(tile_node(env.k, 0), "after the DMA hits");
      expect_summary('0, '0, "after the DMA hits");
    end

    // Reset clears the retired ways. The misses' marks go too, so that the
    // model is strict about these lines again.
    env.reset();
    env.configure();
    foreach (retired[i]) begin
      rm.read_err_injected.delete(retired[i]);
      rm.read_err_injected.delete(fresh_lines[i]);
      rm.write_err_injected.delete(retired[i]);
      rm.write_err_injected.delete(wide_lines[i]);
    end
    foreach (retired[i]) begin
      cz_tb_dma_xfer x;
      cz_tb_op op;
      line_data_t memory_data;
      bit good;
      bit written;
      int tile;
      tile = i % int'(env.tiles);
      memory_data = env.mem.read(retired[i]);
      x = env.dma.read_start(AXI_ID_W'($urandom), line_addr(retired[i]), 3, AXI_BURST_INCR);
      env.dma.wait_xfer(x);
      good = x.done && !x.dropped && x.rdata.size() == 4;
      for (int n = 0; n < x.rdata.size() && good; n++) begin
        good = x.rresp[n] == AXI_RESP_OKAY && x.rdata[n] === memory_data[n*AXI_DATA_W+:AXI_DATA_W];
      end
      if (!good) begin
        rm.error($sformatf("line %h after reset: DMA read not served from memory", retired[i]));
      end
      dbe_dma_reset_write(fresh_lines[i], 1'b1, written);
      good &= written;
      dbe_dma_reset_write(wide_lines[i], 1'b0, written);
      good &= written;
      op = start(tile, OP_LOAD, retired[i], FILL_E);
      env.wait_op(op);
      if (op.fill_err || env.l2[tile].dat[retired[i]] !== memory_data) begin
        rm.error($sformatf(
                 "line %h after reset: err %0b, data %h, memory %h",
                 retired[i],
                 op.fill_err,
                 env.l2[tile].dat[retired[i]],
                 memory_data
                 ));
      end else if (good) begin
        rm.hit("dir_dbe_dma_cleared_by_reset");
      end
    end
    expect_summary('0, '0, "after reset");
    env.finish();
  endtask

  function string dbe_dma_kind_name(int kind);
    case (kind)
      0: return "PutE";
      1: return "DMA read";
      default: return "DMA write";
    endcase
  endfunction

  // The line and the lines beside it lie in one 4 KB page, are free and are
  // in sets without a retired way
  function bit dbe_dma_line_ok(cz_line_t line);
    if (line[5:0] == 6'd0 || line[5:0] == 6'd63 || rm.in_retired_set(line)) return 1'b0;
    for (int i = -1; i <= 1; i += 2) begin
      cz_line_t next;
      next = line + cz_line_t'(i);
      if (used.exists(next) || rm.in_retired_set(next)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // INCR bursts of 16-byte beats over count whole lines, one of which
  // misses beside the retired way
  task dbe_dma_read(cz_line_t first, int count, cz_line_t miss, output cz_tb_dma_xfer x);
    x = env.dma.read_start(AXI_ID_W'($urandom), line_addr(first), 4 * count - 1, AXI_BURST_INCR);
    dbe_dma_expect(x, miss);
  endtask

  task dbe_dma_write(cz_line_t first, int count, cz_line_t miss, output cz_tb_dma_xfer x);
    x = env.dma.write_start(AXI_ID_W'($urandom), line_addr(first), 4 * count - 1, AXI_BURST_INCR);
    dbe_dma_expect(x, miss);
  endtask

  // The reference model has no rule for a retired directory set. Once the
  // burst is accepted, the missing line is marked as failed at home, as a
  // memory error would mark it, and dma_err_strict then makes the model
  // demand SLVERR with zero data for that line's run, or on B. The test
  // also checks the responses itself.
  task dbe_dma_expect(cz_tb_dma_xfer x, cz_line_t miss);
    while (!x.accepted && !x.done) env.wait_cycles(1);
    if (x.write) begin
      if (rm.write_err_injected.exists(miss)) rm.write_err_injected[miss]++;
      else rm.write_err_injected[miss] = 1;
    end else begin
      if (rm.read_err_injected.exists(miss)) rm.read_err_injected[miss]++;
      else rm.read_err_injected[miss] = 1;
    end
    env.dma.wait_xfer(x);
    if (!x.done || x.dropped) return;
    if (x.write) begin
      if (x.bresp != AXI_RESP_SLVERR) begin
        rm.error($sformatf(
                 "DMA %s: BRESP %0d for a miss beside a retired way", x.describe(), x.bresp));
      end else if (x.lines.size() > 1) begin
        rm.hit("dir_dbe_dma_write_miss_slverr");
      end else begin
        rm.hit("dir_dbe_dma_partial_miss_slverr");
      end
      return;
    end
    for (int n = 0; n < x.beats(); n++) begin
      cz_line_t line;
      logic [1:0] expect_resp;
      line = x.beat_line(n);
      expect_resp = line == miss ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      if (x.rresp[n] != expect_resp) begin
        rm.error($sformatf(
                 "DMA %s beat %0d (line %h): RRESP %0d, expected %0d",
                 x.describe(),
                 n,
                 line,
                 x.rresp[n],
                 expect_resp
                 ));
        return;
      end
    end
    rm.hit("dir_dbe_dma_read_miss_slverr");
  endtask

  // A miss is logged once, at node 0 alone
  task dbe_dma_logged(cz_tb_dma_xfer x, cz_line_t miss, cz_node_t home);
    string step;
    step = $sformatf("after the DMA %s", x.describe());
    env.wait_idle();
    expect_record(tile_node(env.k, 0), ERR_DMA, x.write ? MSG_WRITEDONE : MSG_DATA, miss, step);
    if (home != tile_node(env.k, 0)) expect_no_record(home, step);
    expect_summary(64'h1, 32'h1 << (ERR_DMA - 1), step);
    clear_records();
    rm.hit("dir_dbe_dma_logged_at_port");
  endtask

  task dbe_dma_served(cz_tb_dma_xfer x);
    env.dma.wait_xfer(x);
    if (!x.done || x.dropped) return;
    if (x.write && x.bresp != AXI_RESP_OKAY) begin
      rm.error($sformatf("DMA %s: BRESP %0d for a hit", x.describe(), x.bresp));
    end
    foreach (x.rresp[n]) begin
      if (x.rresp[n] != AXI_RESP_OKAY) begin
        rm.error($sformatf("DMA %s beat %0d: RRESP %0d for a hit", x.describe(), n, x.rresp[n]));
      end
    end
  endtask

  function void dbe_dma_written(cz_line_t line);
    line_data_t seen;
    seen = env.mem.read(line);
    if (seen !== rm.gold(line)) begin
      rm.error($sformatf("line %h: memory %h, golden %h", line, seen, rm.gold(line)));
    end
  endfunction

  // A write after reset to a line that missed before it. The line is still
  // left out of the model's checks, so the test merges the bytes itself.
  task dbe_dma_reset_write(cz_line_t line, bit full, output bit written);
    cz_tb_dma_xfer x;
    line_data_t old;
    line_data_t data;
    line_strb_t strb;
    line_data_t expect_data;
    line_data_t seen;
    logic [PADDR_W-1:0] addr;
    old  = env.mem.read(line);
    addr = line_addr(line);
    if (full) x = env.dma.write_start(AXI_ID_W'($urandom), addr, 3, AXI_BURST_INCR);
    else x = env.dma.write_start(AXI_ID_W'($urandom), addr + 48'd36, 2, AXI_BURST_INCR, 2, 1'b0);
    env.dma.wait_xfer(x);
    env.wait_idle();
    rm.dma_line_piece(x, line, data, strb);
    expect_data = rm.merge(old, data, strb);
    seen = env.mem.read(line);
    written = x.done && !x.dropped && x.bresp == AXI_RESP_OKAY && seen === expect_data;
    if (!written) begin
      rm.error($sformatf(
               "line %h after reset: DMA write BRESP %0d, memory %h, expected %h",
               line,
               x.bresp,
               seen,
               expect_data
               ));
    end
  endtask

  // Every tile's record and cause bits cleared
  task clear_records();
    env.apb.write(env.apb.REG_ERR_CLEAR, 32'h100);
    env.apb.write(env.apb.REG_IRQ_STATUS, 32'h3f);
  endtask

  // The node's record holds an error of the code, found by a message of
  // type msg for the line, and count errors in all. Causes default to the
  // code's own.
  task expect_record(cz_node_t node, cz_err_e code, cz_msg_e msg, cz_line_t line, string step,
                     int count = 1, logic [31:0] causes = '0);
    logic [31:0] info;
    logic [31:0] expect_info;
    expect_info = {16'(count), 3'b0, 5'(msg), 4'(code), 2'b0, count > 1, 1'b1};
    if (causes == '0) causes = 32'h1 << (code - 1);
    env.apb.write(env.apb.REG_RB_NODE, 32'(node));
    env.apb.read(env.apb.REG_ERR_INFO, info);
    if (info !== expect_info) begin
      rm.error($sformatf(
               "line %h %0s: node %0d ERR_INFO %h, expected %h (%s of a %s)",
               line,
               step,
               node,
               info,
               expect_info,
               code.name(),
               msg.name()
               ));
    end
    env.apb.read_check(env.apb.REG_ERR_LINE_LO, line[31:0]);
    env.apb.read_check(env.apb.REG_ERR_LINE_HI, 32'(line[LINE_W-1:32]));
    env.apb.read_check(env.apb.REG_ERR_CAUSE, causes);
    env.apb.read_check(env.apb.REG_SBE_COUNT, 32'h0);
  endtask

  task expect_no_record(cz_node_t node, string step);
    logic [31:0] info;
    env.apb.write(env.apb.REG_RB_NODE, 32'(node));
    env.apb.read(env.apb.REG_ERR_INFO, info);
    if (info !== 32'h0) begin
      rm.error($sformatf("%0s: node %0d ERR_INFO %h, expected no record", step, node, info));
    end
    env.apb.read_check(env.apb.REG_ERR_CAUSE, 32'h0);
  endtask

  // Causes, pending nodes and the interrupt, read at least five cycles
  // after the last error or clear
  task expect_summary(logic [63:0] pending, logic [31:0] causes, string step);
    logic [31:0] seen;
    env.wait_cycles(5);
    env.apb.read(env.apb.REG_IRQ_STATUS, seen);
    if (seen !== causes) rm.error($sformatf("%0s: IRQ_STATUS %h, expected %h", step, seen, causes));
    env.apb.read_check(env.apb.REG_ERR_PENDING_LO, pending[31:0]);
    env.apb.read_check(env.apb.REG_ERR_PENDING_HI, pending[63:32]);
    if (env.apb.vif.irq !== (causes != 0)) begin
      rm.error($sformatf("%0s: interrupt %b, expected %0b", step, env.apb.vif.irq, causes != 0));
    end
  endtask

  `include "cz_tb_tests_reset.svh"
endclass

// DMA tests at the top level
class cz_tb_tests_dma extends cz_tb_tests_amo;
  function new(cz_tb_env env);
    super.new(env);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1'b1;
    case (name)
      "dma_bursts": t_dma_bursts();
      "dma_cases": t_dma_cases();
      "dma_order": t_dma_order();
      "dma_column0": t_dma_column0();
      "dma_err": t_dma_err();
      "dma_reset": t_dma_reset();
      "random_mix": t_random_mix();
      "model_check": t_model_check();
      "dma_wrap": t_dma_wrap();
      "dma_write_ids": t_dma_write_ids();
      default: super.run_more(name, found);
    endcase
  endtask

  function logic [PADDR_W-1:0] line_addr(cz_line_t line);
    return {line, 6'b0};
  endfunction

  // A legal burst of random type, size and length that starts in the line
  // and may run into the lines after it, never across 4 KB
  function cz_axi_ax_t random_ax(cz_line_t line, int max_beats, bit allow_fixed);
    cz_axi_ax_t ax;
    int unsigned size;
    int unsigned bytes;
    int unsigned beats;
    int unsigned pick;
    longint unsigned addr;
    longint unsigned page_end;
    ax = env.dma.make_ax(AXI_ID_W'($urandom), '0, 0, AXI_BURST_INCR);
    size = $urandom_range(4);
    bytes = 1 << size;
    pick = $urandom_range(99);
    addr = longint'(line_addr(line)) + longint'($urandom_range(LINE_BYTES - 1));
    if (pick < 25) begin
      int lens[4] = '{2, 4, 8, 16};
      ax.burst = AXI_BURST_WRAP;
      beats = lens[$urandom_range(3)];
      addr = addr & ~longint'(bytes - 1);
    end else begin
      if (pick < 25 + (allow_fixed ? 4 : 0)) ax.burst = AXI_BURST_FIXED;
      beats = $urandom_range(max_beats, 1);
      if ($urandom_range(3) == 0) addr = addr & ~longint'(bytes - 1);
      // Stay inside the 4 KB page
      page_end = (addr | 64'hfff) + 1;
      while (beats > 1 && (addr & ~longint'(bytes - 1)) + longint'(beats) * bytes > page_end) begin
        beats = beats / 2;
      end
    end
    ax.addr = PADDR_W'(addr);
    ax.size = 3'(size);
    ax.len = 8'(beats - 1);
    ax.lock = $urandom_range(19) == 0;
    return ax;
  endfunction

  // A write may share lines only with writes of its own AWID still pending
  // in the model, so that their order is the AXI order
  function bit pick_write_id(cz_tb_dma_xfer x);
    int other;
    other = -1;
    foreach (x.lines[i]) begin
      if (!rm.dma_pend.exists(x.lines[i])) continue;
      for (int p = 0; p < rm.dma_pend[x.lines[i]].size(); p++) begin
        int id;
        id = rm.dma_pend[x.lines[i]][p].id;
        if (other >= 0 && other != id) return 1'b0;
        other = id;
      end
    end
    foreach (env.dma.aw_q[i]) begin
      foreach (x.lines[j]) begin
        foreach (env.dma.aw_q[i].lines[k]) begin
          if (env.dma.aw_q[i].lines[k] == x.lines[j]) begin
            if (other >= 0 && other != int'(env.dma.aw_q[i].ax.id)) return 1'b0;
            other = int'(env.dma.aw_q[i].ax.id);
          end
        end
      end
    end
    if (other >= 0) x.ax.id = 5'(other);
    return 1'b1;
  endfunction

  // A write that would share a line with a pending write of another AWID
  // goes out as a read instead
  function cz_tb_dma_xfer submit_ax(cz_axi_ax_t ax, bit write, bit full);
    cz_tb_dma_xfer x;
    x = env.dma.new_xfer(write, ax);
    if (write) begin
      env.dma.fill_random(x, full);
      if (!pick_write_id(x)) x = env.dma.new_xfer(1'b0, x.ax);
    end
    env.dma.submit(x);
    return x;
  endfunction

  function cz_tb_dma_xfer random_xfer(cz_line_t line, bit write, int max_beats, bit allow_fixed);
    return submit_ax(random_ax(line, max_beats, allow_fixed), write, $urandom_range(2) != 0);
  endfunction

  bit dma_stop;

  task wait_dma_below(int limit);
    while (!dma_stop && env.dma.outstanding(env.dma.rd_out) + env.dma.outstanding(env.dma.wr_out) +
           env.dma.ar_q.size() + env.dma.aw_q.size() >= limit) begin
      env.wait_cycles(1);
    end
  endtask

  // Bursts of every type, size, length and alignment over two pages
  task t_dma_bursts();
    cz_line_t lines[$];
    cz_line_t base;
    // FIXED bursts are logged with ERR_DMA, which raises the interrupt
    env.irq_allowed = 1'b1;
    env.configure();
    base = cz_line_t'({$urandom, $urandom}) & ~cz_line_t'(63);
    for (int i = 0; i < 128; i++) lines.push_back(base + cz_line_t'(i));
    for (int i = 0; i < cfg.ops; i++) begin
      cz_line_t line;
      line = lines[$urandom_range(lines.size() - 1)];
      wait_dma_below(8);
      void'(random_xfer(line, $urandom_range(1), i % 16 == 0 ? 256 : 20, 1'b1));
      if (i % 64 == 0) begin
        // The longest burst: a whole page. A page write that meets pending
        // writes of two AWIDs goes out as a read, so the first page burst is
        // a write, made while only one burst waits, and the second a read.
        bit write;
        write = i == 0 ? 1'b1 : i == 64 ? 1'b0 : 1'($urandom_range(1));
        wait_dma_below(8);
        void'(submit_ax(env.dma.make_ax(AXI_ID_W'($urandom), line_addr(base + cz_line_t'(64 * $urandom_range(1))),
                                        255, AXI_BURST_INCR), write, 1'b1));
      end
    end
    env.dma.wait_idle(cfg.max_cycles);
    rm.note($sformatf("DMA: %0d reads and %0d writes, at most %0d and %0d outstanding",
                      env.dma.reads_done, env.dma.writes_done, env.dma.max_reads_out,
                      env.dma.max_writes_out));
    env.finish();
  endtask

  // One blocking burst covering a line, whole or a part of it
  task dma_line_write(cz_line_t line, bit whole, int id = 3);
    cz_tb_dma_xfer x;
    if (whole) begin
      x = env.dma.write_start(5'(id), line_addr(line), 3, AXI_BURST_INCR);
    end else begin
      x = env.dma.write_start(5'(id), line_addr(line) + 48'd20, 1, AXI_BURST_INCR, 3, 1'b0);
    end
    env.dma.wait_xfer(x);
  endtask

  task dma_line_read(cz_line_t line, int id = 4);
    cz_tb_dma_xfer x;
    x = env.dma.read_start(5'(id), line_addr(line), 3, AXI_BURST_INCR);
    env.dma.wait_xfer(x);
  endtask

  // DMA against every state of the line at the L2s
  task t_dma_cases();
    cz_line_t line;
    int dead;
    int tiles;
    int sharers[$];
    tiles = int'(env.tiles);
    dead = tiles > 4 ? 4 : -1;
    if (dead >= 0) rm.tile_live[dead] = 1'b0;
    env.plan_remap();
    env.configure(1'b1);

    for (int round = 0; round < 3; round++) begin
      // Full-line write to a coarse line whose group holds the dead tile
      line = new_line();
      sharers.delete();
      for (int t = 0; t < tiles; t++) if (rm.tile_live[t]) sharers.push_back(t);
      foreach (sharers[i]) load(sharers[i], line);
      dma_line_write(line, 1'b1);
      foreach (sharers[i]) expect_state(sharers[i], line, L2_STATE_I, "DMA line write to coarse");
      if (sharers.size() >= 5 && dead >= 0) rm.hit("dma_line_write_coarse_dead_tile");
      load(1, line, FILL_E);

      // Full-line write to a line in M
      line = new_line();
      store(2, line, FILL_M);
      dma_line_write(line, 1'b1);
      expect_state(2, line, L2_STATE_I, "DMA line write to M");
      if (probes(2, line, PROBE_INV) == 1) rm.hit("dma_line_write_on_m");
      load(1, line, FILL_E);

      // Partial write to a line in M, merged with the dirty data
      line = new_line();
      store(3, line, FILL_M);
      dma_line_write(line, 1'b0);
      expect_state(3, line, L2_STATE_I, "DMA partial write to M");
      if (probes(3, line, PROBE_INV) == 1) rm.hit("dma_partial_write_on_m");
      load(0, line, FILL_E);

      // Partial write to a line no one holds
      line = new_line();
      dma_line_write(line, 1'b0);
      rm.hit("dma_partial_write_uncached");
      load(2, line, FILL_E);

      // Reads of a line in M and in E: the owner keeps it and still hits
      for (int kind = 0; kind < 2; kind++) begin
        int owner;
        owner = kind == 0 ? 1 : 3;
        line = new_line();
        if (kind == 0) store(owner, line, FILL_M);
        else load(owner, line, FILL_E);
        dma_line_read(line);
        expect_state(owner, line, kind == 0 ? L2_STATE_M : L2_STATE_E, "DMA read of an owned line");
        if (probes(owner, line, PROBE_READ) == 1) begin
          rm.hit(rm.choose(kind == 0, "dma_read_owner_m", "dma_read_owner_e"));
        end
        begin
          int requests;
          requests = rm.covered("req_L2_GETM") + rm.covered("req_L2_UPGRADE");
          store(owner, line);
          expect_count("requests for a store after a DMA read",
                       rm.covered("req_L2_GETM") + rm.covered("req_L2_UPGRADE"), requests);
        end
        // The Put must reach home before the GetS, or the GetS is
        // forwarded to the writeback buffer and rightly gets FILL_S
        evict(owner, line);
        env.wait_idle();
        dma_line_read(line);
        load(2, line, FILL_E);
      end
    end

    // A write crossing the owner's PutM, and a read crossing a FwdGetM
    for (int offset = -6; offset < 30; offset += 3) begin
      cz_tb_dma_xfer x;
      cz_tb_op op;
      int writes_before;
      int probes_before;
      line = new_line();
      store(0, line, FILL_M);
      writes_before = rm.writes_of(line);
      probes_before = env.l2[0].probes_with_copy(line);
      if (offset < 0) begin
        x = env.dma.write_start(5'd6, line_addr(line) + 48'd8, 1, AXI_BURST_INCR, 3, 1'b0);
        env.wait_cycles(-offset);
        op = start(0, OP_EVICT, line);
      end else begin
        op = start(0, OP_EVICT, line);
        env.wait_cycles(offset);
        x = env.dma.write_start(5'd6, line_addr(line) + 48'd8, 1, AXI_BURST_INCR, 3, 1'b0);
      end
      env.dma.wait_xfer(x);
      env.wait_op(op);
      env.wait_idle();
      // Taken from the PutM's buffer, the merged line is written once
      if (env.l2[0].probes_with_copy(line) > probes_before) rm.hit("dma_write_probe_before_putm");
      else if (rm.writes_of(line) - writes_before == 1) rm.hit("dma_write_crossing_putm");
      else rm.hit("dma_write_after_putm");
      load(1, line, FILL_E);

      line = new_line();
      store(0, line, FILL_M);
      op = start(1, OP_STORE, line, FILL_M);
      env.wait_cycles(offset + 6);
      x = env.dma.read_start(5'd7, line_addr(line), 3, AXI_BURST_INCR);
      env.wait_op(op);
      env.dma.wait_xfer(x);
      if (x.accept_cycle < op.fill_valid_cycle && x.done_cycle > op.req_cycle) begin
        rm.hit("dma_read_crossing_fwdgetm");
      end
      evict(1, line);
    end
    env.finish();
  endtask

  // Per-ID order. Writes on one AWID to lines on different homes, the last
  // line polled by an L2 until the new data shows, then the earlier lines
  // read; and reads on one ARID with the first one's memory data held back.
  task t_dma_order();
    env.configure();
    for (int round = 0; round < 6; round++) begin
      cz_line_t lines[$];
      cz_tb_dma_xfer xs[$];
      int poller;
      bit seen_new;
      int polls;
      for (int i = 0; i < 6; i++) lines.push_back(new_line(i % int'(env.tiles)));
      poller = round % int'(env.tiles);
      foreach (lines[i]) load((poller + 1) % env.tiles, lines[i]);
      // B is taken late, so the polls see the data before the model learns
      // of it from the response
      env.dma.ready_bp = 100;
      foreach (lines[i]) xs.push_back(env.dma.write_start(5'd9, line_addr(lines[i]), 3, AXI_BURST_INCR));
      seen_new = 1'b0;
      polls = 0;
      while (!seen_new && polls < 60) begin
        load(poller, lines[$]);
        seen_new = !rm.dma_pend.exists(lines[$]);
        if (seen_new && !xs[$].done) rm.hit("dma_write_order_polled");
        evict(poller, lines[$]);
        polls++;
      end
      for (int i = 0; i < lines.size() - 1; i++) load(poller, lines[i]);
      env.dma.ready_bp = cfg.dma_bp;
      foreach (xs[i]) env.dma.wait_xfer(xs[i]);
      foreach (lines[i]) evict((poller + 1) % env.tiles, lines[i]);
    end

    for (int round = 0; round < 4; round++) begin
      cz_line_t lines[$];
      cz_tb_dma_xfer xs[$];
      for (int i = 0; i < 5; i++) lines.push_back(new_line(i % int'(env.tiles)));
      cz_tb_axi_mem::hold_line[lines[0]] = 1'b1;
      foreach (lines[i]) begin
        xs.push_back(env.dma.read_start(5'd11, line_addr(lines[i]) + 48'(16 * (i % 4)),
                                        i % 2 ? 7 : 3, AXI_BURST_INCR));
      end
      env.wait_cycles(300);
      if (xs[0].done) rm.error("DMA read finished while its memory data was held");
      cz_tb_axi_mem::hold_line.delete();
      foreach (xs[i]) env.dma.wait_xfer(xs[i]);
      for (int i = 1; i < xs.size(); i++) begin
        if (xs[i].done_cycle <= xs[i-1].done_cycle) rm.error("DMA reads on one ARID out of order");
      end
      rm.hit("dma_read_order_one_id");
    end
    env.finish();
  endtask

  function bit reach_both(cz_tb_paths paths, int a, int b);
    if (a == b) return 1'b1;
    return paths.count_direct(a % 8, a / 8, b % 8, b / 8) != 0 &&
        paths.count_direct(b % 8, b / 8, a % 8, a / 8) != 0;
  endfunction

  // K = 8 with router 8 dead, so column 0 is cut below the I/O port: DMA
  // reads of lines on the bridges of tiles 16 and 48
  task t_dma_column0();
    cz_tb_paths paths;
    int fused[$];
    cz_line_t lines[$];
    int bridge_nodes[2];
    if (env.k != 8) $fatal(1, "the column-0 case is for an 8 by 8 mesh");
    paths = new(env.k);
    paths.node_dead[8] = 1'b1;
    env.router_dead[8] = 1'b1;
    for (int t = 0; t < int'(env.tiles); t++) rm.tile_live[t] = !paths.node_dead[t];

    // Fuse the tile with the most unreachable live partners until none are left
    forever begin
      int worst;
      int worst_count;
      worst = -1;
      worst_count = 0;
      for (int t = 0; t < int'(env.tiles); t++) begin
        int count;
        if (!rm.tile_live[t]) continue;
        count = 0;
        for (int u = 0; u < int'(env.tiles); u++) begin
          if (u == t || !rm.tile_live[u]) continue;
          count += (paths.count_direct(t % 8, t / 8, u % 8, u / 8) == 0);
          count += (paths.count_direct(u % 8, u / 8, t % 8, t / 8) == 0);
        end
        if (count > worst_count) begin
          worst = t;
          worst_count = count;
        end
      end
      if (worst < 0) break;
      rm.tile_live[worst] = 1'b0;
      fused.push_back(worst);
    end
    rm.note($sformatf("router 8 dead, tiles fused off: %p", fused));
    env.plan_remap();
    env.configure(1'b1, 1'b1);

    // Lines of bridges 0 and 2 whose home reaches node 0 and the bridge
    bridge_nodes = '{16, 48};
    while (lines.size() < 24) begin
      cz_line_t line;
      int home;
      int bridge;
      line = new_line();
      bridge = rm.bridge_of(line);
      if (bridge != 0 && bridge != 2) continue;
      home = rm.home_tile(line);
      if (!reach_both(paths, home, 0) || !reach_both(paths, home, bridge_nodes[bridge/2])) continue;
      lines.push_back(line);
    end
    foreach (lines[i]) begin
      if (i % 3 == 1) begin
        int tile;
        tile = rm.tile_live[1] ? 1 : 2;
        store(tile, lines[i], FILL_M);
        evict(tile, lines[i]);
      end
    end
    foreach (lines[i]) begin
      cz_tb_dma_xfer x;
      x = env.dma.read_start(5'(i), line_addr(lines[i]), 3, AXI_BURST_INCR);
      env.dma.wait_xfer(x, 20000);
      if (x.done && x.rresp[0] == AXI_RESP_OKAY) rm.hit("dma_column0_read");
    end
    env.finish();
  endtask

  // Memory errors on lines that only the DMA port uses
  task t_dma_err();
    cz_line_t base;
    env.irq_allowed = 1'b1;
    env.configure();
    base = cz_line_t'({$urandom, $urandom}) & ~cz_line_t'(63);
    for (int i = 0; i < cfg.ops; i++) begin
      cz_tb_dma_xfer x;
      x = random_xfer(base + cz_line_t'($urandom_range(63)), $urandom_range(1), 12, 1'b0);
      env.dma.wait_xfer(x);
    end
    cfg.mem_read_err  = 0;
    cfg.mem_write_err = 0;
    env.finish();
  endtask

  // The reference model's ordering rules on made-up events, no traffic
  task t_model_check();
    cz_line_t line;
    cz_line_t other;
    line_data_t data;
    cz_tb_dma_xfer first;
    cz_tb_dma_xfer second;
    cz_tb_dma_xfer read;
    int expect_errors;
    env.wait_reset_done();
    expect_errors = rm.errors;
    cfg.amo_expect_err = 1'b0;
    cfg.dma_expect_decerr = 1'b0;

    // Three AMOADDs answered in another order than home performed them
    line = new_line();
    data = env.mem.pattern(line);
    data[63:0] = 64'd10;
    preset(line, data);
    rm.amo_issue(0, line, AMO_ADD, 1'b1, 6'd0, 64'd5);
    rm.amo_issue(1, line, AMO_ADD, 1'b1, 6'd0, 64'd7);
    rm.amo_issue(2, line, AMO_ADD, 1'b1, 6'd0, 64'd100);
    rm.amo_result(2, line, 1'b0, 64'd22);
    rm.amo_result(0, line, 1'b0, 64'd17);
    if (!rm.amo_busy(line)) rm.error("model: AMOs settled before the first one was answered");
    rm.amo_result(1, line, 1'b0, 64'd10);
    data = rm.gold(line);
    if (rm.amo_busy(line) || data[63:0] !== 64'd122) rm.error("model: AMO chain");

    // A copy shows a DMA write and then an AMO, neither answered yet
    first = env.dma.write_start(5'd3, line_addr(line) + 48'd16, 0, AXI_BURST_INCR);
    env.dma.aw_q.delete();
    env.dma.w_q.delete();
    rm.dma_write_accepted(first);
    rm.amo_issue(0, line, AMO_SWAP, 1'b0, 6'd20, 64'h42);
    data = rm.merge(rm.gold(line), {first.wdata[0], 128'b0}, {16'hffff, 16'h0});
    data[20*8+:32] = 32'h42;
    rm.check_data(0, line, data, "model check");
    rm.amo_result(0, line, 1'b0, {{32{first.wdata[0][4*8+31]}}, first.wdata[0][4*8+:32]});
    rm.dma_write_done(first);
    if (rm.gold(line) !== data || rm.dma_pend.exists(line)) rm.error("model: DMA write and AMO");

    // Seeing the later of two writes on one AWID applies the earlier one
    other = new_line();
    first = env.dma.write_start(5'd4, line_addr(other), 3, AXI_BURST_INCR);
    second = env.dma.write_start(5'd4, line_addr(line), 3, AXI_BURST_INCR);
    env.dma.aw_q.delete();
    env.dma.w_q.delete();
    rm.dma_write_accepted(first);
    rm.dma_write_accepted(second);
    read = env.dma.read_start(5'd5, line_addr(other), 0, AXI_BURST_INCR);
    env.dma.ar_q.delete();
    rm.dma_read_accepted(read);
    data = {second.wdata[3], second.wdata[2], second.wdata[1], second.wdata[0]};
    rm.check_data(1, line, data, "model check");
    if (rm.dma_pend.exists(other)) rm.error("model: earlier write on the AWID still pending");
    read.rdata.push_back(first.wdata[0]);
    read.rresp.push_back(AXI_RESP_OKAY);
    rm.dma_read_beat(read, 0);
    rm.dma_read_done(read);
    rm.dma_write_done(first);
    rm.dma_write_done(second);
    if (rm.errors == expect_errors) rm.hit("model_checked");

    // Nothing of this reached the fabric
    rm.restart();
    rm.touched.delete();
    env.dma.next_seq = 0;

    // This test skips env.finish(), which prints the cover counts
    rm.report();
  endtask

  // WRAP reads that start inside a line while an L2 writes new versions of
  // that line. Shapes are beats and AxSIZE: one line, then two, then four.
  task t_dma_wrap();
    int shapes[8][2] = '{'{2, 2}, '{2, 4}, '{4, 4}, '{8, 3}, '{16, 2}, '{8, 4}, '{16, 3}, '{16, 4}};
    env.configure();
    for (int round = 0; round < cfg.ops; round++) begin
      foreach (shapes[s]) begin
        for (int mode = 0; mode < 2; mode++) dma_wrap_case(shapes[s][0], shapes[s][1], mode == 1);
      end
    end
    env.finish();
  endtask

  // One WRAP read. The tile that writes the first line either holds it in M
  // before the read or takes it with a GetM that races the read.
  task dma_wrap_case(int beats, int size, bit getm_race);
    int unsigned bytes;
    int unsigned container;
    int span;
    int step;
    int tile;
    int waited;
    cz_line_t base;
    cz_line_t first;
    logic [PADDR_W-1:0] addr;
    int unsigned prior[cz_line_t];
    cz_tb_dma_xfer x;
    cz_tb_op stores[$];
    bit raced;
    bit counts_ok;
    string name;

    bytes = 1 << size;
    container = bytes * beats;
    span = container > LINE_BYTES ? container / LINE_BYTES : 1;
    name = $sformatf("dma_wrap_b%0d_l%0d", beats, span);

    // Fresh lines for the container, and a first beat that is neither at a
    // line boundary nor at the start of the container
    base = new_line() & ~cz_line_t'(span - 1);
    for (int i = 0; i < span; i++) used[base+cz_line_t'(i)] = 1'b1;
    do step = $urandom_range(beats - 1, 1); while ((step * bytes) % LINE_BYTES == 0);
    addr = line_addr(base) + PADDR_W'(step * bytes);
    if (container < LINE_BYTES) begin
      addr += PADDR_W'(container * $urandom_range(LINE_BYTES / container - 1));
    end
    first = cz_line_t'(addr >> OFFSET_W);
    tile  = $urandom_range(env.tiles - 1);
    for (int i = 0; i < span; i++) prior[base+cz_line_t'(i)] = readonce_count(base + cz_line_t'(i));

    // The read, with stores to the first line until its last beat
    if (!getm_race) store(tile, first, FILL_M);
    env.l2[tile].whole_line_stores = 1'b1;
    x = env.dma.read_start(AXI_ID_W'($urandom), addr, beats - 1, AXI_BURST_WRAP, size);
    if (getm_race) env.wait_cycles($urandom_range(12));
    waited = 0;
    while (!x.done && waited < env.dma.timeout) begin
      if (stores.size() == 0 || stores[$].done) stores.push_back(start(tile, OP_STORE, first));
      env.wait_cycles($urandom_range(3, 1));
      waited++;
    end
    env.dma.wait_xfer(x);
    if (stores.size() > 0) env.wait_op(stores[$]);
    env.l2[tile].whole_line_stores = 1'b0;
    raced = 1'b0;
    foreach (stores[i]) begin
      raced |= stores[i].done && stores[i].done_cycle > x.accept_cycle &&
          stores[i].done_cycle < x.done_cycle;
    end

    // One ReadOnce per line of the container, none without the I/O port
    env.wait_cycles(100);
    counts_ok = 1'b1;
    foreach (prior[line]) begin
      int unsigned seen;
      int unsigned expect_count;
      seen = readonce_count(line) - prior[line];
      expect_count = cfg.dma_expect_decerr ? 0 : 1;
      if (seen != expect_count) begin
        counts_ok = 1'b0;
        rm.error(
            $sformatf(
            "DMA %s: %0d ReadOnce for line %h, expected %0d", x.describe(), seen, line, expect_count
            ));
      end
    end
    if (x.done && !x.dropped && counts_ok) begin
      rm.hit(name);
      rm.hit("dma_wrap_readonce_counted");
      if (raced) rm.hit({name, "_raced"});
    end
    evict(tile, first);
  endtask

  // Two writes of different AWIDs to the same two lines, back to back. Home
  // may take them in either order, but each line write is whole, so a line
  // must end as one order or the other leaves it. The golden model keeps
  // writes of one line in AXI order, so these lines are checked here alone.
  task t_dma_write_ids();
    env.configure();
    for (int round = 0; round < cfg.ops; round++) begin
      cz_line_t base;
      int owner;
      line_data_t old[2];
      cz_tb_dma_xfer writes[2];
      base = new_line() & ~cz_line_t'(1);
      used[base+1] = 1'b1;
      owner = round % 3 == 0 ? -1 : $urandom_range(env.tiles - 1);
      if (owner >= 0) store(owner, base + cz_line_t'(round % 2), FILL_M);
      for (int i = 0; i < 2; i++) begin
        old[i] = rm.gold(base + cz_line_t'(i));
        rm.poison(base + cz_line_t'(i), "writes of two AWIDs checked by the test");
      end
      // Each burst starts in the first line and ends in the second
      for (int i = 0; i < 2; i++) begin
        int chunk;
        int len;
        logic [PADDR_W-1:0] addr;
        chunk = $urandom_range(3);
        addr = line_addr(base) + PADDR_W'(16 * chunk);
        len = $urandom_range(7 - chunk, 4 - chunk);
        writes[i] =
            env.dma.write_start(5'(2 * round + i), addr, len, AXI_BURST_INCR, 4, round % 4 < 2);
      end
      foreach (writes[i]) env.dma.wait_xfer(writes[i]);
      env.wait_idle();
      for (int i = 0; i < 2; i++) begin
        cz_line_t line;
        line_data_t data[2];
        line_strb_t strb[2];
        line_data_t in_order;
        line_data_t reversed;
        line_data_t seen;
        line = base + cz_line_t'(i);
        foreach (writes[w]) rm.dma_line_piece(writes[w], line, data[w], strb[w]);
        in_order = rm.merge(rm.merge(old[i], data[0], strb[0]), data[1], strb[1]);
        reversed = rm.merge(rm.merge(old[i], data[1], strb[1]), data[0], strb[0]);
        seen = env.mem.read(line);
        if (seen === in_order) rm.hit("dma_write_ids_in_order");
        else if (seen === reversed) rm.hit("dma_write_ids_reversed");
        else
          rm.error($sformatf(
                   "line %h after two writes of different AWIDs: %h, expected %h or %h",
                   line,
                   seen,
                   in_order,
                   reversed
                   ));
        if (strb[0] & strb[1]) rm.hit("dma_write_ids_overlap");
      end
    end
    env.finish();
  endtask

  // Random DMA bursts over a line pool while the L2s work on it
  task dma_random(cz_line_t pool[$], int count, int max_beats);
    for (int i = 0; i < count && !dma_stop; i++) begin
      wait_dma_below(6);
      if (dma_stop) break;
      void'(random_xfer(pool[$urandom_range(pool.size() - 1)], $urandom_range(1), max_beats, 1'b0));
      env.wait_cycles($urandom_range(20));
    end
  endtask

  task t_random_mix();
    cz_line_t pool[$];
    env.configure();
    line_pool(cfg.lines, pool);
    start_random(cfg.ops, pool);
    dma_stop = 1'b0;
    dma_random(pool, cfg.ops / 2, 8);
    env.wait_idle(cfg.max_cycles, "random traffic with DMA");
    rm.hit("dma_mixed_with_l2");
    env.finish();
  endtask

  // Reset in DMA and L2 traffic; DMA bursts waiting at the port go out in
  // the first cycle after the reset
  task t_dma_reset();
    cz_line_t pool[$];
    env.configure();
    for (int round = 0; round < 3; round++) begin
      cz_tb_dma_xfer first[$];
      line_pool(cfg.lines, pool);
      start_random(cfg.ops, pool);
      dma_stop = 1'b0;
      fork
        begin
          fork
            dma_random(pool, 1000, 8);
          join_none
          env.wait_cycles(800 + $urandom_range(800));
          rm.note($sformatf("reset in DMA traffic, round %0d", round));
          dma_stop = 1'b1;
          env.reset_left = 5 + $urandom_range(10);
          env.wait_cycles(2);
          wait fork;
        end
      join
      first.push_back(submit_ax(env.dma.make_ax(5'd1, line_addr(pool[0]), 3, AXI_BURST_INCR), 1'b0, 1'b1));
      first.push_back(submit_ax(env.dma.make_ax(5'd2, line_addr(pool[1]), 3, AXI_BURST_INCR), 1'b1, 1'b1));
      env.wait_reset_done();
      env.configure();
      foreach (first[i]) env.dma.wait_xfer(first[i]);
      line_pool(cfg.lines, pool);
      start_random(cfg.ops / 4, pool);
      env.wait_idle(cfg.max_cycles, "traffic after reset");
      rm.hit("dma_reset_in_traffic");
    end
    env.finish();
  endtask
endclass
